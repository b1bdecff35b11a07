Synthetic route table
=====================

The fixed-seed table that sizes the default memories (requirements: 120K IPv4
and 30K IPv6 prefixes, internet-like length mix). Generator and layout model:
``dv/tb/ilx_table_pkg.sv``. The figures below approximate the commonly
reported shape of the global table (/24 the largest IPv4 class, /48 the
largest IPv6 class); they are not taken from a measured data set. The model
was fixed before the fit was measured and is not tuned to it.

Sizes
-----

========= ======== ======== ===================================
VRF       IPv4     IPv6     role
========= ======== ======== ===================================
0         100,000  25,000   internet table
1..511    20,000   5,000    VPNs; VRF v drawn with weight 1/v
total     120,000  30,000
========= ======== ======== ===================================

Lengths (per 10,000 prefixes)
-----------------------------

VRF 0, IPv4:

==== === === === === === === === === === === === === === ==== === ====
/8   /9  /10 /11 /12 /13 /14 /15 /16 /17 /18 /19 /20 /21 /22  /23 /24
2    2   4   10  25  45  75  100 140 100 170 300 430 460 1000 950 6187
==== === === === === === === === === === === === === === ==== === ====

VRF 0, IPv6:

=== === === === === === ==== === === === === === === === === === === === === === === === ==== === === ===
/20 /24 /28 /29 /30 /31 /32  /33 /34 /35 /36 /37 /38 /39 /40 /41 /42 /43 /44 /45 /46 /47 /48  /52 /56 /64
5   10  30  600 80  50  1800 100 100 70  300 50  100 60  500 60  120 50  700 100 250 250 4555 10  30  20
=== === === === === === ==== === === === === === === === === === === === === === === === ==== === === ===

VPN VRFs:

====== === === === === ==== === === === === ==== ====
IPv4   /16 /20 /22 /23 /24  /26 /27 /28 /29 /30  /32
\      200 300 500 500 4500 300 300 200 200 1500 1500
====== === === === === ==== === === === === ==== ====

====== === === ==== ==== ====
IPv6   /32 /40 /48  /56  /64
\      200 300 3000 2000 4500
====== === === ==== ==== ====

Placement
---------

Prefixes cluster in two steps, each a Yule process: a prefix opens a new
cluster with probability p, else joins an existing one chosen in proportion to
the prefixes it already holds (heavy-tailed cluster sizes, mean 1/p). Inside
its cluster a prefix joins a hot sub-block the same way, and takes random bits
below the sub-block, cut to its length.

======== ============================ ============= ============ ==========
table    prefixes                     cluster (p)   hot block    block (p)
======== ============================ ============= ============ ==========
v4 VRF 0 len <= 16: uniform over      --            --           --
         first octets 1..223 but 10,
         127
v4 VRF 0 len > 16                     /16 (1/24)    /20          1/4
v6 VRF 0 len <= 32: uniform in an     --            --           --
         RIR block
v6 VRF 0 len > 32                     /32 (1/8)     /40          1/2
v4 VPN   all, per VRF                 /16 (1/16)    /24          1/3
v6 VPN   all, per VRF                 /48 (1/8)     /56          1/2
======== ============================ ============= ============ ==========

New clusters: an unused unicast /16 (IPv4 VRF 0); a /32 in an RIR block
(IPv6 VRF 0); a /16 in 10/8, 172.16/12 or 192.168/16 with weights 60/25/15
(IPv4 VPN); a /48 in fd00::/8 (IPv6 VPN). RIR blocks and weights: 2001::/16
10, 2400::/12 25, 2600::/12 25, 2800::/12 5, 2a00::/12 30, 2c00::/12 5. A
prefix equal to one already drawn is drawn again. Next hops are uniform in
1..2^20-1. Seed 1.

Layout model
------------

The trie layout is fixed by the route set (Ilex-LPM architecture, Budgets to
confirm first): words per bank, not places.

============== =================================================================
bank           words
============== =================================================================
node 0         one root word per (VRF, family) table with a prefix of length >= 1
node k+1       per node of level k with n children: 2^ceil(log2 n)
result         per node holding m prefixes: ceil(m/4) rounded up to a power of two
scratch        64 words in each node bank, 32 in the result bank
============== =================================================================

A node at level k exists when a prefix of length >= 1 lies in it
(level ceil(len/6)-1) or below it. Fill = (words + scratch) / depth; the fit
holds when every bank is at most 85% full at the default depths (node banks
16K, 12K, 12K, 32K, 24K, 16K, 12K, 24K, 8K, 8K, 8K words for levels 0..10;
96K result words). The same model predicts FREE_WORDS (depth minus scratch
minus words) after every command batch when a reduced table is loaded
through the command port.

Measured fit
------------

Layout model on the seed-1 table (150,000 prefixes, 76,444 trie nodes) at the
default depths, measured by ``make -C dv run TESTS=fit_layout`` (part of
``make test``); fill includes scratch. The fit holds: the fullest bank is
node bank 5 at 76.4%.

====== ====== ====== ====== ====== ====== ====== ====== ====== ====== ====== ======
node 0 1      2      3      4      5      6      7      8      9      10     result
====== ====== ====== ====== ====== ====== ====== ====== ====== ====== ====== ======
16K    12K    12K    32K    24K    16K    12K    24K    8K     8K     8K     96K
987    1,474  6,505  21,992 15,931 12,449 7,295  14,980 1,259  2,814  2,335  75,567
6.4%   12.5%  53.5%  67.3%  65.1%  76.4%  59.9%  61.2%  16.1%  35.1%  29.3%  76.9%
====== ====== ====== ====== ====== ====== ====== ====== ====== ====== ====== ======

With eleven equal banks of 16K words (176K in all) the same table put node
banks 3, 4 and 7 at 134.6%, 97.6% and 91.8%; the per-level depths (172K)
follow the prefix-length mix (microarchitecture, Node bank depths).

Words per bank by part of the table (bank 3 / 4 / 7): VRF 0 IPv4 14,782 / 0 /
0 (11,689 occupied /18s, about 8 of its /19../24 prefixes each); VRF 0 IPv6
324 / 8,422 / 13,121; VPN IPv4 4,841 / 5,633 / 0; VPN IPv6 2,045 / 1,876 /
1,859. The VPN tables cost most per prefix: each VPN trie is sparse, so a hot
/24 or /56 takes nodes of its own at every level.
