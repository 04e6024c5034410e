`timescale 1ns / 1ps
`include "bz_defs.vh"

module bz_gate_tb;
  localparam CHECKED = 19;
  localparam INIT_CREDIT_EDGE = 257;

  reg clk;
  reg rst_n;
  integer reset_cycles;
  integer run_cycles;

  // inputs idle, payloads zero
  reg s_req_valid = 1'b0;
  reg s_rsp_valid = 1'b0;
  reg s_dat_valid = 1'b0;
  reg m_snp_credit = 1'b0;
  reg m_rsp_credit = 1'b0;
  reg m_dat_credit = 1'b0;
  reg s_apb_psel = 1'b0;
  reg s_apb_penable = 1'b0;
  reg [`BZ_APB_ADDR_W-1:0] s_apb_paddr = {`BZ_APB_ADDR_W{1'b0}};

  wire irq;
  wire s_req_credit;
  wire s_rsp_credit;
  wire s_dat_credit;
  wire m_snp_valid;
  wire m_rsp_valid;
  wire m_dat_valid;
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire s_axi_awready;
  wire s_axi_wready;
  wire s_axi_bvalid;
  wire s_axi_arready;
  wire s_axi_rvalid;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire [31:0] s_apb_prdata;

  bz_home u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_id     (4'd3),
      .irq          (irq),
      .s_req_valid  (s_req_valid),
      .s_req_flit   ({`BZ_REQ_W{1'b0}}),
      .s_req_credit (s_req_credit),
      .s_rsp_valid  (s_rsp_valid),
      .s_rsp_flit   ({`BZ_RSP_W{1'b0}}),
      .s_rsp_credit (s_rsp_credit),
      .s_dat_valid  (s_dat_valid),
      .s_dat_flit   ({`BZ_DAT_W{1'b0}}),
      .s_dat_credit (s_dat_credit),
      .m_snp_valid  (m_snp_valid),
      .m_snp_flit   (),
      .m_snp_credit (m_snp_credit),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_flit   (),
      .m_rsp_credit (m_rsp_credit),
      .m_dat_valid  (m_dat_valid),
      .m_dat_flit   (),
      .m_dat_credit (m_dat_credit),
      .m_axi_awid   (),
      .m_axi_awaddr (),
      .m_axi_awlen  (),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b0),
      .m_axi_wdata  (),
      .m_axi_wstrb  (),
      .m_axi_wlast  (),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b0),
      .m_axi_bid    ({`BZ_HID_W{1'b0}}),
      .m_axi_bresp  (2'd0),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (),
      .m_axi_araddr (),
      .m_axi_arlen  (),
      .m_axi_arsize (),
      .m_axi_arburst(),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b0),
      .m_axi_rid    ({`BZ_HID_W{1'b0}}),
      .m_axi_rdata  ({`BZ_DATA_W{1'b0}}),
      .m_axi_rresp  (2'd0),
      .m_axi_rlast  (1'b0),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (m_axi_rready),
      .s_axi_awid   ({`BZ_IOID_W{1'b0}}),
      .s_axi_awaddr ({`BZ_PA_W{1'b0}}),
      .s_axi_awlen  (8'd0),
      .s_axi_awsize (3'd0),
      .s_axi_awburst(2'd0),
      .s_axi_awvalid(1'b0),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  ({`BZ_DATA_W{1'b0}}),
      .s_axi_wstrb  ({`BZ_STRB_W{1'b0}}),
      .s_axi_wlast  (1'b0),
      .s_axi_wvalid (1'b0),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (),
      .s_axi_bresp  (),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (1'b0),
      .s_axi_arid   ({`BZ_IOID_W{1'b0}}),
      .s_axi_araddr ({`BZ_PA_W{1'b0}}),
      .s_axi_arlen  (8'd0),
      .s_axi_arsize (3'd0),
      .s_axi_arburst(2'd0),
      .s_axi_arvalid(1'b0),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (),
      .s_axi_rdata  (),
      .s_axi_rresp  (),
      .s_axi_rlast  (),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (1'b0),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (1'b0),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (32'd0),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr)
  );

  // control outputs, pslverr last
  wire [CHECKED-1:0] control = {
    irq,
    s_req_credit,
    s_rsp_credit,
    s_dat_credit,
    m_snp_valid,
    m_rsp_valid,
    m_dat_valid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    s_apb_pready,
    s_apb_pslverr
  };

  function [8*16-1:0] control_name;
    input integer index;
    begin
      case (index)
        18: control_name = "irq";
        17: control_name = "s_req_credit";
        16: control_name = "s_rsp_credit";
        15: control_name = "s_dat_credit";
        14: control_name = "m_snp_valid";
        13: control_name = "m_rsp_valid";
        12: control_name = "m_dat_valid";
        11: control_name = "m_axi_awvalid";
        10: control_name = "m_axi_wvalid";
        9: control_name = "m_axi_bready";
        8: control_name = "m_axi_arvalid";
        7: control_name = "m_axi_rready";
        6: control_name = "s_axi_awready";
        5: control_name = "s_axi_wready";
        4: control_name = "s_axi_bvalid";
        3: control_name = "s_axi_arready";
        2: control_name = "s_axi_rvalid";
        1: control_name = "s_apb_pready";
        default: control_name = "s_apb_pslverr";
      endcase
    end
  endfunction

  initial clk = 1'b0;
  always #0.938 clk = ~clk;

  // edge numbers as in the reset section of the specification
  integer edge_number;
  integer reset_edges;
  integer first_credit_edge;
  integer errors;
  integer apb_reads;
  integer bit_index;
  integer unknown_before_reset;

  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      reset_edges <= reset_edges + 1;
      edge_number <= -1;
    end else if (reset_edges > 0) begin
      edge_number <= edge_number + 1;
    end
  end

  // outputs of a cycle are sampled in its middle
  always @(negedge clk) begin
    if (reset_edges > 0) begin
      for (bit_index = 0; bit_index < CHECKED; bit_index = bit_index + 1) begin
        if (control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1) begin
          if (errors < 20) begin
            $display("gate: %0s is %b in the cycle of edge %0d", control_name(bit_index),
                     control[bit_index], edge_number);
          end
          errors = errors + 1;
        end
      end
      if (edge_number < 0 && control[CHECKED-1:1] !== {(CHECKED - 1) {1'b0}}) begin
        $display("gate: control outputs %b in a reset cycle, expected low", control[CHECKED-1:1]);
        errors = errors + 1;
      end
      if (edge_number >= 0 && first_credit_edge < 0 && s_req_credit === 1'b1) begin
        first_credit_edge = edge_number;
      end
    end
  end

  initial begin
    rst_n = 1'bx;
    edge_number = -1;
    reset_edges = 0;
    first_credit_edge = -1;
    errors = 0;
    apb_reads = 0;
    unknown_before_reset = 0;
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 1;
    if (!$value$plusargs("CYCLES=%d", run_cycles)) run_cycles = 600;

    // reset sampled low at reset_cycles edges
    @(negedge clk);
    unknown_before_reset = 0;
    for (bit_index = 0; bit_index < CHECKED; bit_index = bit_index + 1) begin
      if (control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1) begin
        unknown_before_reset = unknown_before_reset + 1;
      end
    end
    rst_n = 1'b0;
    repeat (reset_cycles) @(negedge clk);
    rst_n = 1'b1;

    // one CONFIG read after initialization
    repeat (300) @(negedge clk);
    s_apb_paddr = 12'h004;
    s_apb_psel  = 1'b1;
    @(negedge clk);
    s_apb_penable = 1'b1;
    while (s_apb_pready !== 1'b1 && apb_reads < 32) begin
      @(negedge clk);
      apb_reads = apb_reads + 1;
    end
    if (s_apb_pready !== 1'b1) begin
      $display("gate: no PREADY within 32 cycles of a CONFIG read");
      errors = errors + 1;
    end else if (s_apb_pslverr !== 1'b0) begin
      $display("gate: CONFIG read answered with PSLVERR %b", s_apb_pslverr);
      errors = errors + 1;
    end
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;

    repeat (run_cycles - 300) @(negedge clk);
    if (first_credit_edge != INIT_CREDIT_EDGE) begin
      $display("gate: first s_req_credit pulse in the cycle of edge %0d, expected %0d",
               first_credit_edge, INIT_CREDIT_EDGE);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display(
          "gate: PASS, %0d control outputs (%0d unknown before reset) known in every cycle from reset to edge %0d, reset %0d cycles, first credit at edge %0d",
          CHECKED, unknown_before_reset, edge_number, reset_cycles, first_credit_edge);
    end else begin
      $display("gate: FAIL, %0d errors", errors);
    end
    $finish;
  end
endmodule
