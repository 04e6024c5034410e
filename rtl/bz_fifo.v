module bz_fifo #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 2,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    output wire               in_ready,
    input  wire [  WIDTH-1:0] in_data,
    output wire               out_valid,
    input  wire               out_ready,
    output wire [  WIDTH-1:0] out_data,
    output wire [COUNT_W-1:0] count
);

  // the head is a register of its own, the body holds the rest
  localparam BODY_N = DEPTH - 1;
  localparam POINTER_W = (BODY_N > 1) ? $clog2(BODY_N) : 1;
  localparam integer POINTER_LAST = BODY_N - 1;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  reg                  head_valid_reg;
  reg  [    WIDTH-1:0] head_data_reg;
  reg  [    WIDTH-1:0] body_mem       [0:BODY_N-1];
  reg  [POINTER_W-1:0] body_rd_reg;
  reg  [POINTER_W-1:0] body_wr_reg;
  reg  [  COUNT_W-1:0] body_count_reg;
  reg  [  COUNT_W-1:0] count_reg;
  reg                  in_ready_reg;
  reg  [  COUNT_W-1:0] count_next;

  wire                 push;
  wire                 pop;
  wire                 head_free;
  wire                 body_empty;
  wire                 body_pop;
  wire                 body_push;
  wire                 bypass;

  assign in_ready   = in_ready_reg;
  assign out_valid  = head_valid_reg;
  assign out_data   = head_data_reg;
  assign count      = count_reg;

  assign push       = in_valid && in_ready;
  assign pop        = head_valid_reg && out_ready;
  assign head_free  = !head_valid_reg || out_ready;
  assign body_empty = (body_count_reg == {COUNT_W{1'b0}});
  assign body_pop   = head_free && !body_empty;
  assign bypass     = head_free && body_empty && push;
  assign body_push  = push && !bypass;

  // head register
  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
    end else if (head_free) begin
      head_valid_reg <= !body_empty || push;
    end
  end

  always @(posedge clk) begin
    if (body_pop) begin
      head_data_reg <= body_mem[body_rd_reg];
    end else if (bypass) begin
      head_data_reg <= in_data;
    end
  end

  // body
  always @(posedge clk) begin
    if (body_push) begin
      body_mem[body_wr_reg] <= in_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      body_rd_reg <= {POINTER_W{1'b0}};
      body_wr_reg <= {POINTER_W{1'b0}};
    end else begin
      if (body_pop) begin
        body_rd_reg <= (body_rd_reg == POINTER_LAST[POINTER_W-1:0]) ? {POINTER_W{1'b0}} : body_rd_reg + 1'b1;
      end
      if (body_push) begin
        body_wr_reg <= (body_wr_reg == POINTER_LAST[POINTER_W-1:0]) ? {POINTER_W{1'b0}} : body_wr_reg + 1'b1;
      end
    end
  end

  // the ready is registered, from the count after this cycle
  always @* begin
    case ({
      push, pop
    })
      2'b10:   count_next = count_reg + COUNT_ONE;
      2'b01:   count_next = count_reg - COUNT_ONE;
      default: count_next = count_reg;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      body_count_reg <= {COUNT_W{1'b0}};
      count_reg      <= {COUNT_W{1'b0}};
      in_ready_reg   <= 1'b0;
    end else begin
      case ({
        body_push, body_pop
      })
        2'b10:   body_count_reg <= body_count_reg + COUNT_ONE;
        2'b01:   body_count_reg <= body_count_reg - COUNT_ONE;
        default: body_count_reg <= body_count_reg;
      endcase
      count_reg    <= count_next;
      in_ready_reg <= (count_next != COUNT_FULL);
    end
  end

endmodule
