// Parser signals of the joint testbench that the joint test's intake figures need.
interface ilx_em_joint_if (
    input logic clk
);
  logic top_key_valid;  // ilx_top's key valid: a key offered and the queue with room
  logic top_key_ready;  // ilx_top's own key ready
endinterface
