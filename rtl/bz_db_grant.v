module bz_db_grant (
    input  wire       clk,
    input  wire       rst_n,
    input  wire [3:0] request,
    output wire [3:0] grant,
    output wire [3:0] fire
);

  localparam PORTS = 4;

  reg     [PORTS-1:0] grant_reg;
  reg     [      1:0] ptr_reg;
  reg     [PORTS-1:0] grant_next;
  wire    [PORTS-1:0] waiting = request & ~fire;
  integer             k;
  reg     [      1:0] cand;

  assign grant = grant_reg;
  assign fire  = request & grant_reg;

  // A grant moves to a waiting requester, round robin from the pointer, and
  // otherwise stays where it is, so one requester streams at full rate.
  always @* begin
    grant_next = grant_reg;
    cand       = 2'd0;
    if (waiting != {PORTS{1'b0}}) begin
      for (k = PORTS - 1; k >= 0; k = k - 1) begin
        cand = ptr_reg + k[1:0];
        if (waiting[cand]) begin
          grant_next = {{(PORTS - 1) {1'b0}}, 1'b1} << cand;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_reg <= {PORTS{1'b0}};
      ptr_reg   <= 2'd0;
    end else begin
      grant_reg <= grant_next;
      case (1'b1)
        fire[0]: ptr_reg <= 2'd1;
        fire[1]: ptr_reg <= 2'd2;
        fire[2]: ptr_reg <= 2'd3;
        fire[3]: ptr_reg <= 2'd0;
        default: ptr_reg <= ptr_reg;
      endcase
    end
  end

endmodule
