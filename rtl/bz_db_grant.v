module bz_db_grant #(
    parameter PORTS = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [PORTS-1:0] request,
    output wire [PORTS-1:0] grant,
    output wire [PORTS-1:0] fire,
    output reg  [PORTS-1:0] grant_next
);

  localparam POINTER_W = 2;

  reg     [    PORTS-1:0] grant_reg;
  reg     [POINTER_W-1:0] pointer_reg;
  wire    [    PORTS-1:0] waiting = request & ~fire;
  integer                 k;
  reg     [POINTER_W-1:0] candidate;

  assign grant = grant_reg;
  assign fire  = request & grant_reg;

  // A grant moves to a waiting requester, round robin from the pointer, and
  // otherwise stays where it is, so one requester streams at full rate.
  always @* begin
    grant_next = grant_reg;
    candidate  = {POINTER_W{1'b0}};
    if (waiting != {PORTS{1'b0}}) begin
      for (k = PORTS - 1; k >= 0; k = k - 1) begin
        candidate = pointer_reg + k[POINTER_W-1:0];
        if (waiting[candidate]) begin
          grant_next = {{(PORTS - 1) {1'b0}}, 1'b1} << candidate;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_reg   <= {PORTS{1'b0}};
      pointer_reg <= {POINTER_W{1'b0}};
    end else begin
      grant_reg <= grant_next;
      case (1'b1)
        fire[0]: pointer_reg <= 2'd1;
        fire[1]: pointer_reg <= 2'd2;
        fire[2]: pointer_reg <= 2'd3;
        fire[3]: pointer_reg <= 2'd0;
        default: pointer_reg <= pointer_reg;
      endcase
    end
  end

endmodule
