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
endinterface
