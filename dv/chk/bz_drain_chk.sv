`include "bz_defs.vh"

module bz_drain_chk (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 drain_done,
    input logic                 walk_hit_valid,
    input logic                 walk_hit_ready,
    input logic                 drn_valid,
    input logic                 drn_ready,
    input logic [`BZ_SLA_W-1:0] drn_sla,
    input logic                 drn_fin_valid,
    input logic [          2:0] count_reg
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
  a_drn_stable :
  assert property (drn_valid && !drn_ready |=> drn_valid && $stable(drn_sla))
  else chk_fail("a_drn_stable");

  // at most four drain requests from the walk hit to the tracker finish
  a_live_max :
  assert property (count_reg <= 3'd4)
  else chk_fail("a_live_max");
  a_fin_counted :
  assert property (drn_fin_valid |-> count_reg != 3'd0)
  else chk_fail("a_fin_counted");
  a_hit_room :
  assert property (walk_hit_valid && walk_hit_ready |-> count_reg < 3'd4 && !drn_valid)
  else chk_fail("a_hit_room");

  // done only with nothing left
  a_done_empty :
  assert property (drain_done |-> count_reg == 3'd0 && !drn_valid)
  else chk_fail("a_done_empty");

endmodule

bind bz_drain bz_drain_chk u_bz_drain_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .drain_done    (drain_done),
    .walk_hit_valid(walk_hit_valid),
    .walk_hit_ready(walk_hit_ready),
    .drn_valid     (drn_valid),
    .drn_ready     (drn_ready),
    .drn_sla       (drn_sla),
    .drn_fin_valid (drn_fin_valid),
    .count_reg     (count_reg)
);
