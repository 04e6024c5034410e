`include "bz_defs.vh"

module bz_drain #(
    parameter LIVE_MAX = 4
) (
    input wire clk,
    input wire rst_n,

    // control block
    input  wire drain_active,
    input  wire drain_start,
    output wire drain_walk,
    output wire drain_done,
    output wire drain_evt,

    // requests live at the start, trackers and recall entries live at the end of the walk
    input wire [`BZ_RB_N-1:0] rb_live,
    input wire [`BZ_TRK_N-1:0] trk_live,
    input wire [`BZ_RECALL_N-1:0] recall_valid,

    // filter walk
    output wire                        walk_start,
    input  wire                        walk_end,
    input  wire                        walk_hit_valid,
    output wire                        walk_hit_ready,
    input  wire [`BZ_SLICE_ADDR_W-1:0] walk_hit_slice_addr,

    // drain requests
    output wire                        drain_valid,
    input  wire                        drain_ready,
    output wire [`BZ_SLICE_ADDR_W-1:0] drain_slice_addr,
    output wire [        `BZ_PL_W-1:0] drain_payload,
    input  wire                        drain_finish_valid
);

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_WAIT = 3'd1;
  localparam [STATE_W-1:0] STATE_START = 3'd2;
  localparam [STATE_W-1:0] STATE_WALK = 3'd3;
  localparam [STATE_W-1:0] STATE_FINISH = 3'd4;
  localparam [STATE_W-1:0] STATE_DONE = 3'd5;
  localparam COUNT_W = 3;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_MAX = LIVE_MAX;
  localparam [`BZ_PL_W-1:0] DRAIN_PAYLOAD = {
    `BZ_KIND_DRAIN, {(`BZ_PL_W - `BZ_KIND_W - `BZ_OP_W) {1'b0}}, `BZ_OP_DRAIN
  };

  reg  [         STATE_W-1:0] state_reg;
  reg  [        `BZ_RB_N-1:0] wait_live_reg;
  reg                         wait_any_reg;
  reg  [       `BZ_TRK_N-1:0] wait_trk_reg;
  reg  [    `BZ_RECALL_N-1:0] wait_recall_reg;
  reg                         start_reg;
  reg  [         COUNT_W-1:0] count_reg;
  reg                         drain_valid_reg;
  reg  [`BZ_SLICE_ADDR_W-1:0] drain_slice_addr_reg;
  reg                         ready_reg;
  reg                         evt_reg;

  wire                        hit_take;
  wire                        drain_take;
  wire [         COUNT_W-1:0] count_next;
  wire                        drain_valid_next;
  wire [        `BZ_RB_N-1:0] wait_live_next;

  assign hit_take = walk_hit_valid && ready_reg;
  assign drain_take = drain_valid_reg && drain_ready;
  assign count_next     = count_reg + (hit_take ? COUNT_ONE : {COUNT_W{1'b0}})
                        - (drain_finish_valid ? COUNT_ONE : {COUNT_W{1'b0}});
  assign drain_valid_next = hit_take || (drain_valid_reg && !drain_ready);
  assign wait_live_next = wait_live_reg & rb_live;

  // an entry refilled in the cycle it frees is waited for too, which only lengthens the wait
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= STATE_IDLE;
      wait_live_reg   <= {`BZ_RB_N{1'b0}};
      wait_any_reg    <= 1'b0;
      wait_trk_reg    <= {`BZ_TRK_N{1'b0}};
      wait_recall_reg <= {`BZ_RECALL_N{1'b0}};
      start_reg       <= 1'b0;
    end else begin
      start_reg <= 1'b0;
      case (state_reg)
        STATE_IDLE: begin
          if (drain_start) begin
            state_reg     <= STATE_WAIT;
            wait_live_reg <= rb_live;
            wait_any_reg  <= 1'b1;
          end
        end
        STATE_WAIT: begin
          wait_live_reg <= wait_live_next;
          wait_any_reg  <= |wait_live_next;
          if (!wait_any_reg) begin
            state_reg <= STATE_START;
            start_reg <= 1'b1;
          end
        end
        STATE_START: begin
          state_reg <= STATE_WALK;
        end
        STATE_WALK: begin
          // every tracker live here is waited for, because one whose lookup has already
          // cleared the entry can still be snooping a masked agent that the walk no longer sees
          if (walk_end) begin
            state_reg    <= STATE_FINISH;
            wait_trk_reg <= trk_live;
            wait_recall_reg <= recall_valid;
          end
        end
        STATE_FINISH: begin
          wait_trk_reg <= wait_trk_reg & trk_live;
          wait_recall_reg <= wait_recall_reg & recall_valid;
          if ((count_reg == {COUNT_W{1'b0}}) && !drain_valid_reg && !(|wait_trk_reg) && !(|wait_recall_reg)) begin
            state_reg <= STATE_DONE;
          end
        end
        default: ;
      endcase
      if (!drain_active) begin
        state_reg <= STATE_IDLE;
      end
    end
  end

  // drain requests, at most LIVE_MAX from the walk hit to the tracker finish
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg       <= {COUNT_W{1'b0}};
      drain_valid_reg <= 1'b0;
      ready_reg       <= 1'b0;
      evt_reg         <= 1'b0;
    end else begin
      count_reg       <= count_next;
      drain_valid_reg <= drain_valid_next;
      ready_reg       <= (state_reg == STATE_WALK) && !drain_valid_next && (count_next < COUNT_MAX);
      evt_reg         <= drain_take;
    end
  end

  always @(posedge clk) begin
    if (hit_take) begin
      drain_slice_addr_reg <= walk_hit_slice_addr;
    end
  end

  assign walk_start       = start_reg;
  assign walk_hit_ready   = ready_reg;
  assign drain_valid      = drain_valid_reg;
  assign drain_slice_addr = drain_slice_addr_reg;
  assign drain_payload    = DRAIN_PAYLOAD;
  assign drain_walk       = (state_reg == STATE_START) || (state_reg == STATE_WALK);
  assign drain_done       = (state_reg == STATE_DONE);
  assign drain_evt        = evt_reg;

endmodule
