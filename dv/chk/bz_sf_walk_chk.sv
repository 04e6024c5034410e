`include "bz_defs.vh"

module bz_sf_walk_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        want,
    input logic                        background_fire,
    input logic                        force_slot,
    input logic                        walk_hit_valid,
    input logic                        walk_hit_ready,
    input logic [`BZ_SLICE_ADDR_W-1:0] walk_hit_slice_addr,
    input logic                        walk_start,
    input logic                        walk_end,
    input logic                        run_reg,
    input logic                        scrub_want,
    input logic                        walk_want,
    input logic                        pick_walk,
    input logic [        `BZ_GROUPS-1:0] drain_mask,
    input logic [        `BZ_GROUPS-1:0] mask_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  int unsigned fail_count = 0;

  function automatic void chk_fail(string name);
    fail_count++;
    $error("%s failed", name);
  endfunction

  // hit register toward the drain engine
  a_hit_stable :
  assert property (rst_n && walk_hit_valid && !walk_hit_ready |=> walk_hit_valid && $stable(
      walk_hit_slice_addr
  ))
  else chk_fail("a_hit_stable");

  logic scrub_read;
  logic walk_read;

  assign scrub_read = background_fire && !pick_walk;
  assign walk_read  = background_fire && pick_walk;

  // a read due while the other is not starts within 20 cycles
  a_scrub_alone_bound :
  assert property (want && scrub_want && !walk_want && !scrub_read [* 21] |-> 1'b0)
  else chk_fail("a_scrub_alone_bound");
  a_walk_alone_bound :
  assert property (want && walk_want && !scrub_want && !walk_read [* 21] |-> 1'b0)
  else chk_fail("a_walk_alone_bound");

  // with the scrub and the walk both due, each starts within 40 cycles
  a_scrub_bound :
  assert property (want && scrub_want && !scrub_read [* 41] |-> 1'b0)
  else chk_fail("a_scrub_bound");
  a_walk_bound :
  assert property (want && walk_want && !walk_read [* 41] |-> 1'b0)
  else chk_fail("a_walk_bound");

  // force bit, and the spacing of forced slots that the F0 hold bound needs
  a_force_due :
  assert property ($past(rst_n) && force_slot |-> $past(want))
  else chk_fail("a_force_due");
  a_force_spacing :
  assert property (rst_n && background_fire |=> !force_slot [* 3])
  else chk_fail("a_force_spacing");

  // the registered mask equals the input while the walk runs
  a_mask_held :
  assert property (run_reg |-> mask_reg == drain_mask)
  else chk_fail("a_mask_held");

  // one end pulse per walk
  a_end_running :
  assert property ($past(rst_n) && walk_end |-> !run_reg && $past(run_reg))
  else chk_fail("a_end_running");

endmodule

bind bz_sf_walk bz_sf_walk_chk u_bz_sf_walk_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .want               (want),
    .background_fire    (background_fire),
    .force_slot         (force_slot),
    .walk_hit_valid     (walk_hit_valid),
    .walk_hit_ready     (walk_hit_ready),
    .walk_hit_slice_addr(walk_hit_slice_addr),
    .walk_start         (walk_start),
    .walk_end           (walk_end),
    .run_reg            (run_reg),
    .scrub_want         (scrub_want),
    .walk_want          (walk_want),
    .pick_walk          (pick_walk),
    .drain_mask         (drain_mask),
    .mask_reg           (mask_reg)
);
