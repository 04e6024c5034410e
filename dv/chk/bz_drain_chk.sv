`include "bz_defs.vh"

module bz_drain_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        drain_done,
    input logic                        walk_hit_valid,
    input logic                        walk_hit_ready,
    input logic                        drain_valid,
    input logic                        drain_ready,
    input logic [`BZ_SLICE_ADDR_W-1:0] drain_slice_addr,
    input logic                        drain_finish_valid,
    input logic [                 2:0] count_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  int unsigned fail_count = 0;

  function automatic void chk_fail(string name);
    fail_count++;
    $error("%s failed", name);
  endfunction

  // drain requests toward the request buffer
  a_drain_stable :
  assert property (drain_valid && !drain_ready |=> drain_valid && $stable(drain_slice_addr))
  else chk_fail("a_drain_stable");

  // at most four drain requests from the walk hit to the tracker finish
  a_live_max :
  assert property (count_reg <= 3'd4)
  else chk_fail("a_live_max");
  a_finish_counted :
  assert property (drain_finish_valid |-> count_reg != 3'd0)
  else chk_fail("a_finish_counted");
  a_hit_room :
  assert property (walk_hit_valid && walk_hit_ready |-> count_reg < 3'd4 && !drain_valid)
  else chk_fail("a_hit_room");

  // done only with nothing left
  a_done_empty :
  assert property (drain_done |-> count_reg == 3'd0 && !drain_valid)
  else chk_fail("a_done_empty");

endmodule

bind bz_drain bz_drain_chk u_bz_drain_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .drain_done        (drain_done),
    .walk_hit_valid    (walk_hit_valid),
    .walk_hit_ready    (walk_hit_ready),
    .drain_valid       (drain_valid),
    .drain_ready       (drain_ready),
    .drain_slice_addr  (drain_slice_addr),
    .drain_finish_valid(drain_finish_valid),
    .count_reg         (count_reg)
);
