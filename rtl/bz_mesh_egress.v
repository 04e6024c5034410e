`include "bz_defs.vh"

module bz_mesh_egress (
    input wire clk,
    input wire rst_n,

    output wire                 m_snp_valid,
    output wire [`BZ_SNP_W-1:0] m_snp_flit,
    input  wire                 m_snp_credit,
    output wire                 m_rsp_valid,
    output wire [`BZ_RSP_W-1:0] m_rsp_flit,
    input  wire                 m_rsp_credit,
    output wire                 m_dat_valid,
    output wire [`BZ_DAT_W-1:0] m_dat_flit,
    input  wire                 m_dat_credit,

    input  wire                 snp_valid,
    output wire                 snp_ready,
    input  wire [`BZ_SNP_W-1:0] snp_flit,
    input  wire                 trsp_valid,
    output wire                 trsp_ready,
    input  wire [`BZ_RSP_W-1:0] trsp_flit,
    input  wire                 crsp_valid,
    output wire                 crsp_ready,
    input  wire [`BZ_RSP_W-1:0] crsp_flit,
    input  wire                 str_valid,
    output wire                 str_ready,
    input  wire [`BZ_DAT_W-1:0] str_flit,
    input  wire                 bdat_valid,
    output wire                 bdat_ready,
    input  wire [`BZ_DAT_W-1:0] bdat_flit
);

  localparam CRD_W = `BZ_LINK_CRD_W;
  localparam [CRD_W-1:0] CRD_ZERO = {CRD_W{1'b0}};
  localparam [CRD_W-1:0] CRD_ONE = {{(CRD_W - 1) {1'b0}}, 1'b1};

  reg  [    CRD_W-1:0] snp_crd_reg;
  reg  [    CRD_W-1:0] rsp_crd_reg;
  reg  [    CRD_W-1:0] dat_crd_reg;

  reg                  snp_out_valid_reg;
  reg  [`BZ_SNP_W-1:0] snp_out_flit_reg;
  reg                  rsp_out_valid_reg;
  reg  [`BZ_RSP_W-1:0] rsp_out_flit_reg;
  reg                  dat_out_valid_reg;
  reg  [`BZ_DAT_W-1:0] dat_out_flit_reg;

  wire                 snp_send;
  wire                 rsp_send;
  wire                 dat_send;

  // snoops
  assign snp_ready = (snp_crd_reg != CRD_ZERO);
  assign snp_send  = snp_valid && snp_ready;

  // responses, round robin between trackers and credit flits
  reg  rsp_last_credit_reg;
  wire rsp_pick_credit = crsp_valid && (!trsp_valid || !rsp_last_credit_reg);
  wire rsp_has_credit = (rsp_crd_reg != CRD_ZERO);

  assign trsp_ready = rsp_has_credit && !rsp_pick_credit;
  assign crsp_ready = rsp_has_credit && rsp_pick_credit;
  assign rsp_send   = rsp_has_credit && (trsp_valid || crsp_valid);

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_last_credit_reg <= 1'b0;
    end else if (rsp_send) begin
      rsp_last_credit_reg <= rsp_pick_credit;
    end
  end

  // data, round robin between the memory stream and buffer read-outs
  // A message that has started keeps the channel until its last beat, so the
  // two beats of a line leave back to back whenever the source has them.
  reg  dat_locked_reg;
  reg  dat_lock_buf_reg;
  reg  dat_last_buf_reg;
  reg  dat_pick_buf;
  wire dat_has_credit = (dat_crd_reg != CRD_ZERO);
  wire dat_out_last;

  always @* begin
    if (dat_locked_reg) begin
      dat_pick_buf = dat_lock_buf_reg;
    end else begin
      dat_pick_buf = bdat_valid && (!str_valid || !dat_last_buf_reg);
    end
  end

  assign str_ready    = dat_has_credit && !dat_pick_buf;
  assign bdat_ready   = dat_has_credit && dat_pick_buf;
  assign dat_send     = (str_valid && str_ready) || (bdat_valid && bdat_ready);
  assign dat_out_last = dat_pick_buf ? bdat_flit[`BZ_DAT_LAST] : str_flit[`BZ_DAT_LAST];

  always @(posedge clk) begin
    if (!rst_n) begin
      dat_locked_reg   <= 1'b0;
      dat_lock_buf_reg <= 1'b0;
      dat_last_buf_reg <= 1'b0;
    end else if (dat_send) begin
      dat_locked_reg   <= !dat_out_last;
      dat_lock_buf_reg <= dat_pick_buf;
      dat_last_buf_reg <= dat_pick_buf;
    end
  end

  // output registers
  always @(posedge clk) begin
    if (!rst_n) begin
      snp_out_valid_reg <= 1'b0;
      rsp_out_valid_reg <= 1'b0;
      dat_out_valid_reg <= 1'b0;
    end else begin
      snp_out_valid_reg <= snp_send;
      rsp_out_valid_reg <= rsp_send;
      dat_out_valid_reg <= dat_send;
    end
  end

  always @(posedge clk) begin
    if (snp_send) begin
      snp_out_flit_reg <= snp_flit;
    end
    if (rsp_send) begin
      rsp_out_flit_reg <= rsp_pick_credit ? crsp_flit : trsp_flit;
    end
    if (dat_send) begin
      dat_out_flit_reg <= dat_pick_buf ? bdat_flit : str_flit;
    end
  end

  assign m_snp_valid = snp_out_valid_reg;
  assign m_snp_flit  = snp_out_flit_reg;
  assign m_rsp_valid = rsp_out_valid_reg;
  assign m_rsp_flit  = rsp_out_flit_reg;
  assign m_dat_valid = dat_out_valid_reg;
  assign m_dat_flit  = dat_out_flit_reg;

  // link credit counters
  function [CRD_W-1:0] credit_next;
    input [CRD_W-1:0] count;
    input credit_in;
    input sent;
    begin
      case ({
        credit_in, sent
      })
        2'b10:   credit_next = count + CRD_ONE;
        2'b01:   credit_next = count - CRD_ONE;
        default: credit_next = count;
      endcase
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      snp_crd_reg <= CRD_ZERO;
      rsp_crd_reg <= CRD_ZERO;
      dat_crd_reg <= CRD_ZERO;
    end else begin
      snp_crd_reg <= credit_next(snp_crd_reg, m_snp_credit, snp_send);
      rsp_crd_reg <= credit_next(rsp_crd_reg, m_rsp_credit, rsp_send);
      dat_crd_reg <= credit_next(dat_crd_reg, m_dat_credit, dat_send);
    end
  end

endmodule
