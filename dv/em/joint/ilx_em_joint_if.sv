// Parser signals of the joint testbench that the joint test's intake figures need.
interface ilx_em_joint_if (
    input logic clk
);
  logic top_key_valid;  // ilx_top's key valid: a key offered and the queue with room
  logic top_key_ready;  // ilx_top's own key ready
  // While ilx_top is in reset the parser may skip it: keys from the test to ilx_em_top alone.
  logic em_only;
  logic em_key_valid;
  ilx_em_pkg::ilx_em_key_t em_key;
  logic em_room;  // the parser's queue has room
  // While ilx_em_top is in reset and init the parser may skip it: keys to ilx_top alone.
  logic top_only;
  // Copies written between edges, which no agent drives: slot_phase_o and ilx_em_top's key
  // handshake as the blocks saw them in the cycle that an edge ends.
  logic phase_seen;
  logic em_valid_seen;
  logic em_ready_seen;
  logic slot_phase;  // slot_phase_o itself, to time its changes
  time last_rise;  // of clk
  always @(posedge clk) last_rise = $time;
endinterface
