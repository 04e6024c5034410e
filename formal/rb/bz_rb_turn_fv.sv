`include "bz_defs.vh"

module bz_rb_turn_fv (
    input wire                                     clk,
    input wire                                     init_done,
    input wire                                     in_valid,
    input wire [                    `BZ_REQ_W-1:0] in_flit,
    input wire [                    `BZ_ERR_W-1:0] in_err,
    input wire                                     io_valid,
    input wire [             `BZ_SLICE_ADDR_W-1:0] io_slice_addr,
    input wire [                     `BZ_PL_W-1:0] io_payload,
    input wire                                     drain_valid,
    input wire [             `BZ_SLICE_ADDR_W-1:0] drain_slice_addr,
    input wire [                     `BZ_PL_W-1:0] drain_payload,
    input wire [                 `BZ_RECALL_N-1:0] recall_valid,
    input wire [`BZ_RECALL_N*`BZ_SLICE_ADDR_W-1:0] recall_slice_addr,
    input wire                                     recall_done_valid,
    input wire [              `BZ_RECALL_BITS-1:0] recall_done_idx,
    input wire                                     dispatch_ready,
    input wire                                     free_valid,
    input wire [                     `BZ_RB_W-1:0] free_idx,
    input wire                                     free_credit,
    input wire                                     credit_return_valid,
    input wire [                  `BZ_AGENT_W-1:0] credit_return_agent,
    input wire [                              2:0] credit_return_count,
    input wire                                     credit_ready
);

  // reset in the first cycle
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // The chain, dispatch queue, credit unit and RAMs are cut, so the live entries and the pool room
  // take any value in every cycle and the turn is proved for any room behaviour.
  bz_req_buffer u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_done             (init_done),
      .in_valid              (in_valid),
      .in_ready              (),
      .in_flit               (in_flit),
      .in_err                (in_err),
      .io_valid              (io_valid),
      .io_ready              (),
      .io_slice_addr         (io_slice_addr),
      .io_payload            (io_payload),
      .drain_valid           (drain_valid),
      .drain_ready           (),
      .drain_slice_addr      (drain_slice_addr),
      .drain_payload         (drain_payload),
      .recall_valid          (recall_valid),
      .recall_slice_addr     (recall_slice_addr),
      .recall_done_valid     (recall_done_valid),
      .recall_done_idx       (recall_done_idx),
      .dispatch_valid        (),
      .dispatch_ready        (dispatch_ready),
      .dispatch_idx          (),
      .dispatch_slice_addr   (),
      .dispatch_payload      (),
      .dispatch_idx_group    (),
      .dispatch_set_group    (),
      .dispatch_payload_group(),
      .free_valid            (free_valid),
      .free_idx              (free_idx),
      .free_credit           (free_credit),
      .credit_return_valid   (credit_return_valid),
      .credit_return_agent   (credit_return_agent),
      .credit_return_count   (credit_return_count),
      .credit_valid          (),
      .credit_ready          (credit_ready),
      .credit_flit           (),
      .rb_live               (),
      .chain_append          ()
  );

  wire [2:0] ready = {u_dut.drain_ready_reg, u_dut.io_ready_reg, u_dut.in_ready_reg};
  wire [2:0] wait_now = {u_dut.drain_wait, u_dut.io_wait, u_dut.mesh_wait};

  // cycles in a row that each source waited, counted from the cycle after init_done rises, when
  // the readies can first be high
  reg [1:0] run[0:2];
  reg [2:0] waited;
  reg any_waited;
  reg init_done_q;

  integer s;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < 3; s = s + 1) run[s] <= 2'd0;
      waited <= 3'b000;
      any_waited <= 1'b0;
      init_done_q <= 1'b0;
    end else begin
      for (s = 0; s < 3; s = s + 1) begin
        if (!(init_done && init_done_q && wait_now[s])) run[s] <= 2'd0;
        else if (run[s] != 2'd3) run[s] <= run[s] + 2'd1;
      end
      waited <= wait_now;
      any_waited <= |wait_now;
      init_done_q <= init_done;
    end
  end

  // A source that waits in two cycles in a row holds the turn in the next, so it is taken in the
  // third cycle of its wait. The turn goes to a waiting source whenever one waits, and to the mesh
  // whenever none waits.
  always @* begin
    if (rst_n) begin
      ready_one_hot : assert ((ready & (ready - 3'b001)) == 3'b000);
      mesh_wait_bounded : assert (run[0] < 2'd2 || ready[0]);
      io_wait_bounded : assert (run[1] < 2'd2 || ready[1]);
      drain_wait_bounded : assert (run[2] < 2'd2 || ready[2]);
      if (init_done_q && any_waited) turn_to_waiter : assert ((ready & waited) != 3'b000);
      if (init_done_q && !any_waited) turn_to_mesh : assert (ready == 3'b001);
    end
  end

endmodule
