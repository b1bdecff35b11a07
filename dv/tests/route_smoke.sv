// Smoke test: a few IPv4 and IPv6 routes under saturating lookups with backpressure.
package route_smoke_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;

  class route_smoke_test extends ilx_test;
    function new();
      super.new("route_smoke");
      max_cycles = 100_000;
    endfunction

    virtual task run();
      ilx_cmd c;
      env.sink.stall_pct = 20;
      env.keys.enabled   = 1;
      env.insert(0, 0, 8, 64'h0A00_0000_0000_0000, 20'h11, c);
      env.insert(0, 0, 24, 64'h0A01_0200_0000_0000, 20'h12, c);
      env.insert(0, 1, 32, 64'h2001_0DB8_0000_0000, 20'h21, c);
      env.insert(0, 0, 0, 64'h0, 20'h99, c);
      env.wait_cycles(500);
      env.delete(0, 0, 24, 64'h0A01_0200_0000_0000, c);
      env.wait_cycles(500);
    endtask
  endclass

  route_smoke_test route_smoke_inst = new();
endpackage
