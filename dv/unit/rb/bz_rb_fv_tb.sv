// drives the small-size proof wrapper with random traffic so that its properties and
// strengthening invariants also run in simulation
module bz_rb_fv_tb;

  logic clk = 1'b0;
  logic accept_req = 1'b0;
  logic [1:0] accept_pick = '0;
  logic accept_line = 1'b0;
  logic [1:0] recall_start = '0;
  logic [1:0] recall_start_line = '0;
  logic recall_done_req = 1'b0;
  logic recall_done_pick = 1'b0;
  logic free_req = 1'b0;
  logic [1:0] free_pick = '0;
  logic dispatch_ready = 1'b0;
  int cycles;
  int dispatched;

  always #5 clk = ~clk;

  bz_rb_order_fv u_fv (
      .clk           (clk),
      .accept_req       (accept_req),
      .accept_pick      (accept_pick),
      .accept_line      (accept_line),
      .recall_start     (recall_start),
      .recall_start_line(recall_start_line),
      .recall_done_req  (recall_done_req),
      .recall_done_pick (recall_done_pick),
      .free_req      (free_req),
      .free_pick     (free_pick),
      .dispatch_ready(dispatch_ready)
  );

  initial begin
    cycles = 0;
    dispatched = 0;
    repeat (500000) begin
      @(negedge clk);
      accept_req <= 1'($urandom_range(0, 1));
      accept_pick <= 2'($urandom);
      accept_line <= 1'($urandom);
      recall_start <= ($urandom_range(0, 9) == 0) ? 2'($urandom) : 2'b00;
      recall_start_line <= 2'($urandom);
      recall_done_req <= ($urandom_range(0, 5) == 0);
      recall_done_pick <= 1'($urandom);
      free_req <= ($urandom_range(0, 2) == 0);
      free_pick <= 2'($urandom);
      dispatch_ready <= ($urandom_range(0, 2) != 0);
      cycles++;
      if (u_fv.dispatch_valid && u_fv.dispatch_ready) dispatched++;
    end
    $display("  order_wrapper: %0d cycles, %0d dispatched", cycles, dispatched);
    if (dispatched > cycles / 50) $display("PASS order_wrapper");
    else $display("FAIL order_wrapper (too little traffic)");
    $finish;
  end

endmodule
