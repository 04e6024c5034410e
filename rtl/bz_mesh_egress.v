`include "bz_defs.vh"

module bz_mesh_egress (
    input wire clk,
    input wire rst_n,

    output wire                 m_rsp_valid,
    output wire [`BZ_RSP_W-1:0] m_rsp_flit,
    input  wire                 m_rsp_credit,
    output wire                 m_dat_valid,
    output wire [`BZ_DAT_W-1:0] m_dat_flit,
    input  wire                 m_dat_credit,

    input  wire                 snp_stall,
    input  wire                 tracker_rsp_valid,
    output wire                 tracker_rsp_ready,
    input  wire [`BZ_RSP_W-1:0] tracker_rsp_flit,
    input  wire                 credit_rsp_valid,
    output wire                 credit_rsp_ready,
    input  wire [`BZ_RSP_W-1:0] credit_rsp_flit,
    input  wire                 stream_valid,
    output wire                 stream_ready,
    input  wire [`BZ_DAT_W-1:0] stream_flit,
    input  wire                 buffer_dat_valid,
    output wire                 buffer_dat_ready,
    input  wire [`BZ_DAT_W-1:0] buffer_dat_flit,
    input  wire                 atomic_dat_valid,
    output wire                 atomic_dat_ready,
    input  wire [`BZ_DAT_W-1:0] atomic_dat_flit,

    output wire link_stall
);

  localparam CREDIT_W = `BZ_LINK_CREDIT_W;
  localparam [CREDIT_W-1:0] CREDIT_ZERO = {CREDIT_W{1'b0}};
  localparam [CREDIT_W-1:0] CREDIT_ONE = {{(CREDIT_W - 1) {1'b0}}, 1'b1};

  localparam DAT_N = 3;
  localparam SOURCE_STREAM = 0;
  localparam SOURCE_BUFFER = 1;
  localparam SOURCE_ATOMIC = 2;

  reg  [ CREDIT_W-1:0] rsp_credit_reg;
  reg  [ CREDIT_W-1:0] dat_credit_reg;
  wire [ CREDIT_W-1:0] rsp_credit_next;
  wire [ CREDIT_W-1:0] dat_credit_next;

  reg                  rsp_out_valid_reg;
  reg  [`BZ_RSP_W-1:0] rsp_out_flit_reg;
  reg                  dat_out_valid_reg;
  reg  [`BZ_DAT_W-1:0] dat_out_flit_reg;

  wire                 rsp_send;
  wire                 dat_send;
  reg                  link_stall_reg;

  // Every ready is a register set one cycle ahead. It goes to one source per
  // channel and only when a link credit will be there. The snoop generator drives
  // the snoop channel and keeps its credits.

  // responses, round robin between trackers and credit flits
  reg  [          1:0] rsp_choice_reg;
  reg  [          1:0] rsp_ready_reg;
  reg                  rsp_last_credit_reg;
  wire [          1:0] rsp_fire = {credit_rsp_valid, tracker_rsp_valid} & rsp_ready_reg;
  wire [          1:0] rsp_waiting = {credit_rsp_valid, tracker_rsp_valid} & ~rsp_fire;
  reg  [          1:0] rsp_choice_next;

  assign tracker_rsp_ready = rsp_ready_reg[0];
  assign credit_rsp_ready = rsp_ready_reg[1];
  assign rsp_send = rsp_fire != 2'b00;

  always @* begin
    case (rsp_waiting)
      2'b01:   rsp_choice_next = 2'b01;
      2'b10:   rsp_choice_next = 2'b10;
      2'b11:   rsp_choice_next = rsp_last_credit_reg ? 2'b01 : 2'b10;
      default: rsp_choice_next = rsp_choice_reg;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_choice_reg      <= 2'b01;
      rsp_ready_reg       <= 2'b00;
      rsp_last_credit_reg <= 1'b0;
    end else begin
      rsp_choice_reg <= rsp_choice_next;
      rsp_ready_reg  <= rsp_choice_next & {2{rsp_credit_next != CREDIT_ZERO}};
      if (rsp_send) begin
        rsp_last_credit_reg <= rsp_fire[1];
      end
    end
  end

  // data, round robin among the memory stream, buffer read-outs and atomics
  // The pointer is three bits wide so that pointer plus offset does not wrap before the
  // compare with DAT_N.
  // A message that has started keeps the channel until its last beat, so the
  // two beats of a line leave back to back whenever the source has them.
  reg     [    DAT_N-1:0] dat_choice_reg;
  reg     [    DAT_N-1:0] dat_ready_reg;
  reg     [          2:0] dat_pointer_reg;
  wire    [    DAT_N-1:0] dat_valid_in = {atomic_dat_valid, buffer_dat_valid, stream_valid};
  wire    [    DAT_N-1:0] dat_fire = dat_valid_in & dat_ready_reg;
  wire    [    DAT_N-1:0] dat_waiting = dat_valid_in & ~dat_fire;
  reg     [    DAT_N-1:0] dat_choice_next;
  reg     [`BZ_DAT_W-1:0] dat_pick_flit;
  integer                 k;
  reg     [          2:0] candidate;

  always @* begin
    case (1'b1)
      dat_fire[SOURCE_BUFFER]: dat_pick_flit = buffer_dat_flit;
      dat_fire[SOURCE_ATOMIC]: dat_pick_flit = atomic_dat_flit;
      default:                 dat_pick_flit = stream_flit;
    endcase
  end

  assign stream_ready = dat_ready_reg[SOURCE_STREAM];
  assign buffer_dat_ready = dat_ready_reg[SOURCE_BUFFER];
  assign atomic_dat_ready = dat_ready_reg[SOURCE_ATOMIC];
  assign dat_send = dat_fire != {DAT_N{1'b0}};

  always @* begin
    dat_choice_next = dat_choice_reg;
    candidate       = 3'd0;
    if (dat_send && !dat_pick_flit[`BZ_DAT_LAST]) begin
      dat_choice_next = dat_fire;
    end else if (dat_waiting != {DAT_N{1'b0}}) begin
      for (k = DAT_N - 1; k >= 0; k = k - 1) begin
        candidate = (dat_pointer_reg + k[1:0] >= DAT_N[1:0]) ? dat_pointer_reg + k[1:0] - DAT_N[1:0] :
            dat_pointer_reg + k[1:0];
        if (dat_waiting[candidate[1:0]]) begin
          dat_choice_next = {{(DAT_N - 1) {1'b0}}, 1'b1} << candidate;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dat_choice_reg  <= {{(DAT_N - 1) {1'b0}}, 1'b1};
      dat_ready_reg   <= {DAT_N{1'b0}};
      dat_pointer_reg <= 3'd0;
    end else begin
      dat_choice_reg <= dat_choice_next;
      dat_ready_reg  <= dat_choice_next & {DAT_N{dat_credit_next != CREDIT_ZERO}};
      case (1'b1)
        dat_fire[SOURCE_STREAM]: dat_pointer_reg <= 3'd1;
        dat_fire[SOURCE_BUFFER]: dat_pointer_reg <= 3'd2;
        dat_fire[SOURCE_ATOMIC]: dat_pointer_reg <= 3'd0;
        default:                 dat_pointer_reg <= dat_pointer_reg;
      endcase
    end
  end

  // output registers
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_out_valid_reg <= 1'b0;
      dat_out_valid_reg <= 1'b0;
    end else begin
      rsp_out_valid_reg <= rsp_send;
      dat_out_valid_reg <= dat_send;
    end
  end

  always @(posedge clk) begin
    if (rsp_send) begin
      rsp_out_flit_reg <= rsp_fire[1] ? credit_rsp_flit : tracker_rsp_flit;
    end
    if (dat_send) begin
      dat_out_flit_reg <= dat_pick_flit;
    end
  end

  assign m_rsp_valid = rsp_out_valid_reg;
  assign m_rsp_flit  = rsp_out_flit_reg;
  assign m_dat_valid = dat_out_valid_reg;
  assign m_dat_flit  = dat_out_flit_reg;

  // link credit counters
  function [CREDIT_W-1:0] credit_next;
    input [CREDIT_W-1:0] count;
    input credit_in;
    input sent;
    begin
      case ({
        credit_in, sent
      })
        2'b10:   credit_next = count + CREDIT_ONE;
        2'b01:   credit_next = count - CREDIT_ONE;
        default: credit_next = count;
      endcase
    end
  endfunction

  assign rsp_credit_next = credit_next(rsp_credit_reg, m_rsp_credit, rsp_send);
  assign dat_credit_next = credit_next(dat_credit_reg, m_dat_credit, dat_send);

  // event: a flit waits while its channel has no link credit
  always @(posedge clk) begin
    if (!rst_n) begin
      link_stall_reg <= 1'b0;
    end else begin
      link_stall_reg <= snp_stall ||
          ((tracker_rsp_valid || credit_rsp_valid) && (rsp_credit_reg == CREDIT_ZERO)) ||
          ((|dat_valid_in) && (dat_credit_reg == CREDIT_ZERO));
    end
  end

  assign link_stall = link_stall_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_credit_reg <= CREDIT_ZERO;
      dat_credit_reg <= CREDIT_ZERO;
    end else begin
      rsp_credit_reg <= rsp_credit_next;
      dat_credit_reg <= dat_credit_next;
    end
  end

endmodule
