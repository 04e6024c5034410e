module bz_ram_fifo #(
    parameter WIDTH   = 64,
    parameter DEPTH   = 4,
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

  // The head is a register, the next entry waits in the output register of
  // the RAM and the rest in the RAM rows.
  localparam ROWS = DEPTH - 2;
  localparam POINTER_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer ROW_LAST = ROWS - 1;
  localparam [POINTER_W-1:0] POINTER_LAST = ROW_LAST[POINTER_W-1:0];
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  reg                  head_valid_reg;
  reg  [    WIDTH-1:0] head_data_reg;
  reg                  next_valid_reg;
  reg  [POINTER_W-1:0] rd_pointer_reg;
  reg  [POINTER_W-1:0] wr_pointer_reg;
  reg  [  COUNT_W-1:0] rows_reg;
  reg  [  COUNT_W-1:0] count_reg;
  reg  [  COUNT_W-1:0] count_next;
  reg                  in_ready_reg;
  wire [    WIDTH-1:0] ram_rd_data;

  wire                 push = in_valid && in_ready_reg;
  wire                 pop = head_valid_reg && out_ready;
  wire                 head_free = !head_valid_reg || pop;
  wire                 rows_empty = (rows_reg == {COUNT_W{1'b0}});
  wire                 head_from_next = head_free && next_valid_reg;
  wire                 bypass = head_free && !next_valid_reg && rows_empty && push;
  wire                 row_write = push && !bypass;
  wire                 row_read = (!next_valid_reg || head_from_next) && !rows_empty;

  assign in_ready  = in_ready_reg;
  assign out_valid = head_valid_reg;
  assign out_data  = head_data_reg;
  assign count     = count_reg;

  bz_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (ROWS),
      .ADDR_W(POINTER_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (row_write),
      .wr_addr(wr_pointer_reg),
      .wr_data(in_data),
      .rd_en  (row_read),
      .rd_addr(rd_pointer_reg),
      .rd_data(ram_rd_data)
  );

  // head register
  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
      next_valid_reg <= 1'b0;
    end else begin
      if (head_free) begin
        head_valid_reg <= next_valid_reg || bypass;
      end
      if (row_read) begin
        next_valid_reg <= 1'b1;
      end else if (head_from_next) begin
        next_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (head_from_next) begin
      head_data_reg <= ram_rd_data;
    end else if (bypass) begin
      head_data_reg <= in_data;
    end
  end

  // rows, a row written in one cycle is read no earlier than the next
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pointer_reg <= {POINTER_W{1'b0}};
      wr_pointer_reg <= {POINTER_W{1'b0}};
      rows_reg <= {COUNT_W{1'b0}};
    end else begin
      if (row_read) begin
        rd_pointer_reg <= (rd_pointer_reg == POINTER_LAST) ? {POINTER_W{1'b0}} : rd_pointer_reg + 1'b1;
      end
      if (row_write) begin
        wr_pointer_reg <= (wr_pointer_reg == POINTER_LAST) ? {POINTER_W{1'b0}} : wr_pointer_reg + 1'b1;
      end
      case ({
        row_write, row_read
      })
        2'b10:   rows_reg <= rows_reg + COUNT_ONE;
        2'b01:   rows_reg <= rows_reg - COUNT_ONE;
        default: rows_reg <= rows_reg;
      endcase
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
      count_reg    <= {COUNT_W{1'b0}};
      in_ready_reg <= 1'b0;
    end else begin
      count_reg    <= count_next;
      in_ready_reg <= (count_next != COUNT_FULL);
    end
  end

endmodule
