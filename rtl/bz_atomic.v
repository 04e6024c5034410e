`include "bz_defs.vh"

module bz_atomic #(
    parameter WORD_W = 64
) (
    input wire clk,
    input wire rst_n,

    // operand slot reservation
    input  wire                 atomic_send_valid,
    output wire                 atomic_send_ready,
    input  wire [`BZ_HID_W-1:0] atomic_send_hid,
    input  wire                 atomic_send_operand,

    // atomic data from the data buffer
    input wire                   dat_evt_valid,
    input wire [  `BZ_HID_W-1:0] dat_evt_hid,
    input wire [`BZ_DATOP_W-1:0] dat_evt_op,
    input wire [   2*WORD_W-1:0] dat_evt_data0,

    // execute
    input  wire                        atomic_exec_valid,
    output wire                        atomic_exec_ready,
    input  wire [       `BZ_HID_W-1:0] atomic_exec_hid,
    input  wire [        `BZ_DB_W-1:0] atomic_exec_line,
    input  wire [       `BZ_AOP_W-1:0] atomic_exec_aop,
    input  wire                        atomic_exec_size,
    /* verilator lint_off UNUSEDSIGNAL */
    // bits [1:0] are zero for an aligned operand
    input  wire [       `BZ_OFF_W-1:0] atomic_exec_offset,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        atomic_exec_sync,
    input  wire [   `BZ_SYNC_OP_W-1:0] atomic_exec_sync_op,
    input  wire [     `BZ_AGENT_W-1:0] atomic_exec_agent,
    input  wire [       `BZ_TXN_W-1:0] atomic_exec_txn,
    input  wire [`BZ_SLICE_ADDR_W-1:0] atomic_exec_slice_addr,
    input  wire                        atomic_exec_rd_err,
    output wire                        atomic_exec_done_valid,
    output wire [       `BZ_HID_W-1:0] atomic_exec_done_hid,
    output wire                        atomic_exec_done_changed,
    output wire                        atomic_exec_done_err,
    output wire                        atomic_exec_done_deferred,

    // word operations of bz_sync
    output wire                        sync_op_valid,
    input  wire                        sync_op_ready,
    output wire [   `BZ_SYNC_OP_W-1:0] sync_op_code,
    output wire [     `BZ_AGENT_W-1:0] sync_op_agent,
    output wire [       `BZ_TXN_W-1:0] sync_op_txn,
    output wire [`BZ_SLICE_ADDR_W-1:0] sync_op_slice_addr,
    output wire [  `BZ_SW_INDEX_W-1:0] sync_op_word,
    output wire [        `BZ_SW_W-1:0] sync_op_old,
    output wire [  `BZ_SW_VALUE_W-1:0] sync_op_value,
    output wire                        sync_op_rd_err,
    input  wire                        sync_done_valid,
    input  wire                        sync_done_write,
    input  wire [        `BZ_SW_W-1:0] sync_done_word,
    input  wire                        sync_done_err,
    input  wire                        sync_done_deferred,
    input  wire                        sync_dat_valid,
    output wire                        sync_dat_ready,
    input  wire [     `BZ_AGENT_W-1:0] sync_dat_agent,
    input  wire [       `BZ_TXN_W-1:0] sync_dat_txn,
    input  wire                        sync_dat_err,
    input  wire [  `BZ_SW_VALUE_W-1:0] sync_dat_value,

    // data buffer read and strobed write
    output wire                  atomic_read_valid,
    input  wire                  atomic_read_ready,
    output wire [  `BZ_DB_W-1:0] atomic_read_line,
    output wire                  atomic_read_beat,
    input  wire                  atomic_read_rvalid,
    input  wire [`BZ_DATA_W-1:0] atomic_read_data,
    output wire                  atomic_write_valid,
    input  wire                  atomic_write_ready,
    output wire [  `BZ_DB_W-1:0] atomic_write_line,
    output wire                  atomic_write_beat,
    output wire [`BZ_DATA_W-1:0] atomic_write_data,
    output wire [`BZ_STRB_W-1:0] atomic_write_strb,

    // result flit
    input  wire                            atomic_result_valid,
    output wire                            atomic_result_ready,
    input  wire [           `BZ_HID_W-1:0] atomic_result_hid,
    /* verilator lint_off UNUSEDSIGNAL */
    // op, hid, beat, last and state are set here
    input  wire [`BZ_DAT_W-`BZ_DATA_W-1:0] atomic_result_header,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                            atomic_dat_valid,
    input  wire                            atomic_dat_ready,
    output wire [           `BZ_DAT_W-1:0] atomic_dat_flit
);

  localparam SLOTS = `BZ_AT_SLOTS;
  localparam SLOT_W = `BZ_AT_SLOT_W;
  localparam HID_W = `BZ_HID_W;
  localparam HALF_W = WORD_W / 2;
  localparam WORD_BYTES = WORD_W / 8;
  localparam HALF_BYTES = HALF_W / 8;
  localparam WORD_LSB = 3;
  localparam HALF_LSB = 2;
  localparam BEAT_BIT = `BZ_OFF_W - 1;
  localparam LANES = `BZ_DATA_W / WORD_W;
  localparam DATA_LSB = `BZ_DAT_W - `BZ_DATA_W;
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_READ = 3'd1;
  localparam [STATE_W-1:0] ST_DATA = 3'd2;
  localparam [STATE_W-1:0] ST_LOW = 3'd3;
  localparam [STATE_W-1:0] ST_HIGH = 3'd4;
  localparam [STATE_W-1:0] ST_WRITE = 3'd5;
  localparam [STATE_W-1:0] ST_SYNC = 3'd6;
  localparam [STATE_W-1:0] ST_WAIT = 3'd7;

  // operand slots: tags in flip-flops, operand and compare value in a register file
  reg     [      SLOTS-1:0] slot_valid_reg;
  reg     [      SLOTS-1:0] slot_data_reg;
  reg     [      SLOTS-1:0] slot_sync_reg;
  reg     [      SLOTS-1:0] slot_skip_reg;
  reg     [SLOTS*HID_W-1:0] slot_hid_reg;
  reg                       atomic_send_ready_reg;

  reg     [     SLOT_W-1:0] free_slot;
  reg     [     SLOT_W-1:0] data_slot;
  reg     [     SLOT_W-1:0] exec_slot;
  reg     [     SLOT_W-1:0] result_slot;
  reg                       data_hit;
  integer                   slot_index;

  wire                      atomic_send_take;
  wire                      data_take;
  wire                      atomic_result_take;
  wire    [      SLOTS-1:0] slot_valid_next;
  wire    [     SLOT_W-1:0] done_slot;
  wire                      result_fire;
  wire                      sync_free;
  reg     [     SLOT_W-1:0] execute_slot_reg;

  // slot of each hid
  always @* begin
    free_slot = {SLOT_W{1'b0}};
    data_slot = {SLOT_W{1'b0}};
    exec_slot = {SLOT_W{1'b0}};
    result_slot = {SLOT_W{1'b0}};
    data_hit = 1'b0;
    for (slot_index = SLOTS - 1; slot_index >= 0; slot_index = slot_index - 1) begin
      if (!slot_valid_reg[slot_index]) begin
        free_slot = slot_index[SLOT_W-1:0];
      end
      if (slot_valid_reg[slot_index] && (slot_hid_reg[slot_index*HID_W+:HID_W] == dat_evt_hid)) begin
        data_slot = slot_index[SLOT_W-1:0];
        data_hit  = 1'b1;
      end
      if (slot_valid_reg[slot_index] && (slot_hid_reg[slot_index*HID_W+:HID_W] == atomic_exec_hid)) begin
        exec_slot = slot_index[SLOT_W-1:0];
      end
      if (slot_valid_reg[slot_index] && (slot_hid_reg[slot_index*HID_W+:HID_W] == atomic_result_hid)) begin
        result_slot = slot_index[SLOT_W-1:0];
      end
    end
  end

  assign atomic_send_take = atomic_send_valid && atomic_send_ready_reg;
  assign data_take = dat_evt_valid && (dat_evt_op == `BZ_DAT_ATOMIC_DATA) && data_hit;
  assign slot_valid_next = (slot_valid_reg
                         | ({{(SLOTS - 1) {1'b0}}, atomic_send_take} << free_slot))
                         & ~({{(SLOTS - 1) {1'b0}}, result_fire} << done_slot)
                         & ~({{(SLOTS - 1) {1'b0}}, sync_free} << execute_slot_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {SLOTS{1'b0}};
      slot_data_reg <= {SLOTS{1'b0}};
      atomic_send_ready_reg <= 1'b0;
    end else begin
      slot_valid_reg <= slot_valid_next;
      atomic_send_ready_reg <= ~(&slot_valid_next);
      if (atomic_send_take) begin
        slot_data_reg[free_slot] <= !atomic_send_operand;
      end
      if (data_take) begin
        slot_data_reg[data_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (atomic_send_take) begin
      slot_hid_reg[free_slot*HID_W+:HID_W] <= atomic_send_hid;
    end
  end

  // execute: one operation at a time, in the steps of the state register
  localparam OP_W = `BZ_AOP_W;
  localparam OFFSET_W = `BZ_OFF_W - HALF_LSB;
  localparam FIELD_W = HID_W + `BZ_DB_W + OP_W + 1 + OFFSET_W + `BZ_AGENT_W + `BZ_TXN_W + `BZ_SLICE_ADDR_W;

  reg     [         STATE_W-1:0] state_reg;
  reg                            execute_sync_reg;
  reg                            execute_skip_reg;
  reg                            atomic_exec_ready_reg;
  reg     [           SLOTS-1:0] wait_reg;
  reg     [          SLOT_W-1:0] last_start_reg;
  reg                            atomic_read_valid_reg;
  reg                            atomic_write_valid_reg;
  reg                            sync_op_valid_reg;
  reg                            done_reg;
  reg                            done_changed_reg;
  reg                            done_err_reg;
  reg                            done_deferred_reg;

  // fields of the running operation, held in the read register of the field array
  wire    [           HID_W-1:0] execute_hid;
  wire    [        `BZ_DB_W-1:0] execute_line;
  wire    [            OP_W-1:0] execute_op;
  wire                           execute_size;
  wire    [`BZ_OFF_W-1:HALF_LSB] execute_offset;
  wire    [     `BZ_AGENT_W-1:0] execute_agent;
  wire    [       `BZ_TXN_W-1:0] execute_txn;
  wire    [`BZ_SLICE_ADDR_W-1:0] execute_slice_addr;
  wire    [         FIELD_W-1:0] field_rd_data;
  wire    [         FIELD_W-1:0] field_wr_data;

  // old value, operand and compare value, upper halves zero for 32 bits
  reg     [          WORD_W-1:0] old_reg;
  reg     [          WORD_W-1:0] operand_reg;
  reg     [          WORD_W-1:0] compare_reg;

  // low halves and compares, then the result
  reg     [          HALF_W-1:0] sum_low_reg;
  reg                            carry_reg;
  reg                            below_low_reg;
  reg                            below_high_reg;
  reg                            equal_high_reg;
  reg                            match_low_reg;
  reg                            match_high_reg;
  reg     [          WORD_W-1:0] new_reg;
  reg     [      `BZ_STRB_W-1:0] strb_reg;

  wire                           atomic_exec_take;
  wire                           atomic_read_take;
  wire                           atomic_write_take;
  wire    [        2*WORD_W-1:0] slot_rd_data;
  wire    [           SLOTS-1:0] start_ready;
  reg     [          SLOT_W-1:0] start_slot;
  reg                            start_found;
  reg     [          SLOT_W-1:0] start_step;
  integer                        start_index;
  wire                           start;

  assign atomic_exec_take = atomic_exec_valid && atomic_exec_ready_reg;
  assign atomic_read_take = atomic_read_valid_reg && atomic_read_ready;
  assign atomic_write_take = atomic_write_valid_reg && atomic_write_ready;

  // execute requests wait in their slots, and one whose operand is in is started round robin
  assign start_ready = wait_reg & slot_data_reg;

  always @* begin
    start_slot  = last_start_reg;
    start_found = 1'b0;
    for (start_index = 1; start_index <= SLOTS; start_index = start_index + 1) begin
      start_step = last_start_reg + start_index[SLOT_W-1:0];
      if (!start_found && start_ready[start_step]) begin
        start_slot  = start_step;
        start_found = 1'b1;
      end
    end
  end

  assign start = (state_reg == ST_IDLE) && start_found;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_reg              <= {SLOTS{1'b0}};
      last_start_reg        <= {SLOT_W{1'b0}};
      atomic_exec_ready_reg <= 1'b0;
      slot_sync_reg         <= {SLOTS{1'b0}};
      slot_skip_reg         <= {SLOTS{1'b0}};
    end else begin
      wait_reg <= (wait_reg | ({{(SLOTS - 1) {1'b0}}, atomic_exec_take} << exec_slot))
                & ~({{(SLOTS - 1) {1'b0}}, start} << start_slot);
      if (start) begin
        last_start_reg <= start_slot;
      end
      atomic_exec_ready_reg <= 1'b1;
      if (atomic_exec_take) begin
        slot_sync_reg[exec_slot] <= atomic_exec_sync;
        slot_skip_reg[exec_slot] <= atomic_exec_sync && atomic_exec_rd_err;
      end
    end
  end

  // The execute fields sit in a register file that is read when the operation starts. Its read
  // register then holds them to the end of the operation, because the next read is the next start.
  assign field_wr_data = {
    atomic_exec_hid,
    atomic_exec_line,
    atomic_exec_sync ? atomic_exec_sync_op : atomic_exec_aop,
    atomic_exec_size,
    atomic_exec_offset[`BZ_OFF_W-1:HALF_LSB],
    atomic_exec_agent,
    atomic_exec_txn,
    atomic_exec_slice_addr
  };

  bz_ram_1r1w #(
      .WIDTH(FIELD_W),
      .DEPTH(SLOTS)
  ) u_field (
      .clk    (clk),
      .wr_en  (atomic_exec_take),
      .wr_addr(exec_slot),
      .wr_data(field_wr_data),
      .rd_en  (start),
      .rd_addr(start_slot),
      .rd_data(field_rd_data)
  );

  assign {
    execute_hid,
    execute_line,
    execute_op,
    execute_size,
    execute_offset,
    execute_agent,
    execute_txn,
    execute_slice_addr
  } = field_rd_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg              <= ST_IDLE;
      atomic_read_valid_reg  <= 1'b0;
      atomic_write_valid_reg <= 1'b0;
      sync_op_valid_reg      <= 1'b0;
      done_reg               <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start && slot_skip_reg[start_slot]) begin
            sync_op_valid_reg <= 1'b1;
            state_reg         <= ST_SYNC;
          end else if (start) begin
            atomic_read_valid_reg <= 1'b1;
            state_reg             <= ST_READ;
          end
        end
        ST_READ: begin
          if (atomic_read_take) begin
            atomic_read_valid_reg <= 1'b0;
            state_reg             <= ST_DATA;
          end
        end
        ST_DATA: begin
          if (atomic_read_rvalid && execute_sync_reg) begin
            sync_op_valid_reg <= 1'b1;
            state_reg         <= ST_SYNC;
          end else if (atomic_read_rvalid) begin
            state_reg <= ST_LOW;
          end
        end
        ST_LOW: begin
          state_reg <= ST_HIGH;
        end
        ST_HIGH: begin
          state_reg              <= ST_WRITE;
          atomic_write_valid_reg <= 1'b1;
        end
        ST_WRITE: begin
          if (atomic_write_take) begin
            atomic_write_valid_reg <= 1'b0;
            done_reg               <= 1'b1;
            state_reg              <= ST_IDLE;
          end
        end
        ST_SYNC: begin
          if (sync_op_ready) begin
            sync_op_valid_reg <= 1'b0;
            state_reg         <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (sync_done_valid && sync_done_write) begin
            atomic_write_valid_reg <= 1'b1;
            state_reg              <= ST_WRITE;
          end else if (sync_done_valid) begin
            done_reg  <= 1'b1;
            state_reg <= ST_IDLE;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (start) begin
      execute_slot_reg <= start_slot;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      execute_sync_reg <= 1'b0;
      execute_skip_reg <= 1'b0;
    end else if (start) begin
      execute_sync_reg <= slot_sync_reg[start_slot];
      execute_skip_reg <= slot_skip_reg[start_slot];
    end
  end

  // comp fields of the execute result, an atomic always writes its value
  always @(posedge clk) begin
    if (state_reg == ST_HIGH) begin
      done_changed_reg  <= 1'b1;
      done_err_reg      <= 1'b0;
      done_deferred_reg <= 1'b0;
    end else if ((state_reg == ST_WAIT) && sync_done_valid) begin
      done_changed_reg  <= sync_done_write;
      done_err_reg      <= sync_done_err;
      done_deferred_reg <= sync_done_deferred;
    end
  end

  // a sync slot is freed at its execute result, because no result request follows
  assign sync_free = done_reg && execute_sync_reg;

  bz_ram_1r1w #(
      .WIDTH(2 * WORD_W),
      .DEPTH(SLOTS)
  ) u_operand (
      .clk    (clk),
      .wr_en  (data_take),
      .wr_addr(data_slot),
      .wr_data(dat_evt_data0),
      .rd_en  (atomic_read_take),
      .rd_addr(execute_slot_reg),
      .rd_data(slot_rd_data)
  );

  // lane select of the old value
  wire [WORD_W-1:0] lane_word;
  wire [HALF_W-1:0] lane_half;

  assign lane_word = atomic_read_data[execute_offset[BEAT_BIT-1:WORD_LSB]*WORD_W+:WORD_W];
  assign lane_half = atomic_read_data[execute_offset[BEAT_BIT-1:HALF_LSB]*HALF_W+:HALF_W];

  always @(posedge clk) begin
    if ((state_reg == ST_DATA) && atomic_read_rvalid) begin
      if (execute_size || execute_sync_reg) begin
        old_reg     <= lane_word;
        operand_reg <= slot_rd_data[WORD_W-1:0];
        compare_reg <= slot_rd_data[2*WORD_W-1:WORD_W];
      end else begin
        old_reg     <= {{HALF_W{1'b0}}, lane_half};
        operand_reg <= {{HALF_W{1'b0}}, slot_rd_data[HALF_W-1:0]};
        compare_reg <= {{HALF_W{1'b0}}, slot_rd_data[WORD_W+:HALF_W]};
      end
    end
  end

  // low half add and the half-word compares
  wire [HALF_W:0] sum_low;

  assign sum_low = {1'b0, old_reg[HALF_W-1:0]} + {1'b0, operand_reg[HALF_W-1:0]};

  always @(posedge clk) begin
    if (state_reg == ST_LOW) begin
      sum_low_reg    <= sum_low[HALF_W-1:0];
      carry_reg      <= sum_low[HALF_W];
      below_low_reg  <= old_reg[HALF_W-1:0] < operand_reg[HALF_W-1:0];
      below_high_reg <= old_reg[WORD_W-1:HALF_W] < operand_reg[WORD_W-1:HALF_W];
      equal_high_reg <= old_reg[WORD_W-1:HALF_W] == operand_reg[WORD_W-1:HALF_W];
      match_low_reg  <= old_reg[HALF_W-1:0] == compare_reg[HALF_W-1:0];
      match_high_reg <= old_reg[WORD_W-1:HALF_W] == compare_reg[WORD_W-1:HALF_W];
    end
  end

  // high half add and the result; a signed compare differs from the unsigned one only
  // when the signs differ
  wire [HALF_W-1:0] sum_high;
  wire              below;
  wire              old_sign;
  wire              operand_sign;
  wire              below_signed;
  wire              match;
  reg  [WORD_W-1:0] result;

  assign sum_high     = old_reg[WORD_W-1:HALF_W] + operand_reg[WORD_W-1:HALF_W]
                      + {{(HALF_W - 1) {1'b0}}, carry_reg};
  assign below = below_high_reg || (equal_high_reg && below_low_reg);
  assign old_sign = execute_size ? old_reg[WORD_W-1] : old_reg[HALF_W-1];
  assign operand_sign = execute_size ? operand_reg[WORD_W-1] : operand_reg[HALF_W-1];
  assign below_signed = (old_sign != operand_sign) ? old_sign : below;
  assign match = match_low_reg && match_high_reg;

  always @* begin
    case (execute_op)
      `BZ_AOP_ADD:  result = {sum_high, sum_low_reg};
      `BZ_AOP_SMIN: result = below_signed ? old_reg : operand_reg;
      `BZ_AOP_SMAX: result = below_signed ? operand_reg : old_reg;
      `BZ_AOP_UMIN: result = below ? old_reg : operand_reg;
      `BZ_AOP_UMAX: result = below ? operand_reg : old_reg;
      `BZ_AOP_SWAP: result = operand_reg;
      `BZ_AOP_CAS:  result = match ? operand_reg : old_reg;
      default:      result = old_reg;
    endcase
  end

  // the new value goes to every lane and the strobes pick one
  wire [`BZ_STRB_W-1:0] strb_word;
  wire [`BZ_STRB_W-1:0] strb_half;

  assign strb_word = {{(`BZ_STRB_W - WORD_BYTES) {1'b0}}, {WORD_BYTES{1'b1}}} <<
      {execute_offset[BEAT_BIT-1:WORD_LSB], {WORD_LSB{1'b0}}};
  assign strb_half = {{(`BZ_STRB_W - HALF_BYTES) {1'b0}}, {HALF_BYTES{1'b1}}} <<
      {execute_offset[BEAT_BIT-1:HALF_LSB], {HALF_LSB{1'b0}}};

  always @(posedge clk) begin
    if (state_reg == ST_HIGH) begin
      new_reg  <= execute_size ? result : {result[HALF_W-1:0], result[HALF_W-1:0]};
      strb_reg <= execute_size ? strb_word : strb_half;
    end else if ((state_reg == ST_WAIT) && sync_done_valid) begin
      new_reg  <= sync_done_word;
      strb_reg <= strb_word;
    end
  end

  // Old values kept for the result flit. The array has twice the rows in use, so that the ASAP7
  // build places it in a register file and not in 320 flip-flops.
  localparam OLD_DEPTH = 2 * SLOTS;

  wire [WORD_W-1:0] old_rd_data;

  bz_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(OLD_DEPTH)
  ) u_old (
      .clk    (clk),
      .wr_en  (state_reg == ST_HIGH),
      .wr_addr({1'b0, execute_slot_reg}),
      .wr_data(old_reg),
      .rd_en  (result_fire),
      .rd_addr({1'b0, done_slot}),
      .rd_data(old_rd_data)
  );

  // results wait in their slots, and the next one whose operand is in is picked round robin
  localparam NODE_W = `BZ_AGENT_W;
  localparam TXN_W = `BZ_TXN_W;

  reg     [       SLOTS-1:0] park_reg;
  reg     [       SLOTS-1:0] park_err_reg;
  reg     [SLOTS*NODE_W-1:0] park_node_reg;
  reg     [ SLOTS*TXN_W-1:0] park_txn_reg;
  reg     [      SLOT_W-1:0] last_slot_reg;
  reg                        out_free_reg;
  reg                        atomic_result_ready_reg;
  reg                        result_load_reg;
  reg                        atomic_dat_valid_reg;
  reg     [      NODE_W-1:0] atomic_dat_node_reg;
  reg     [  `BZ_MHID_W-1:0] atomic_dat_hid_reg;
  reg     [       TXN_W-1:0] atomic_dat_txn_reg;
  reg                        atomic_dat_err_reg;
  reg     [      WORD_W-1:0] atomic_dat_data_reg;
  reg                        sync_dat_ready_reg;
  reg                        result_turn_reg;

  wire    [       SLOTS-1:0] result_ready;
  wire                       result_direct;
  wire                       sync_fire;
  wire                       out_free_next;
  wire                       result_turn_next;
  reg     [      SLOT_W-1:0] pick_slot;
  reg                        pick_found;
  reg     [      SLOT_W-1:0] pick_step;
  integer                    pick_index;

  assign atomic_result_take = atomic_result_valid && atomic_result_ready_reg;
  assign result_ready = park_reg & slot_data_reg;

  always @* begin
    pick_slot  = last_slot_reg;
    pick_found = 1'b0;
    for (pick_index = 1; pick_index <= SLOTS; pick_index = pick_index + 1) begin
      pick_step = last_slot_reg + pick_index[SLOT_W-1:0];
      if (!pick_found && result_ready[pick_step]) begin
        pick_slot  = pick_step;
        pick_found = 1'b1;
      end
    end
  end

  // A result whose operand is in leaves at once when no parked one is ready, and waits in its slot
  // otherwise. A result whose memory read failed can arrive before its AtomicData. It keeps its
  // slot, so the late operand still lands there and never in the slot of a later atomic with the
  // same HID.
  assign result_direct = atomic_result_take && slot_data_reg[result_slot] && !pick_found;
  assign done_slot = pick_found ? pick_slot : result_slot;
  assign sync_fire = sync_dat_valid && sync_dat_ready_reg;
  assign result_fire = out_free_reg && (pick_found || result_direct) && !sync_fire;

  // A sync value is offered the output whenever it is free, except right after a sync value that
  // left while a result was ready. That result gets the output next, so neither side starves.
  assign out_free_next = !result_fire && !sync_fire && !result_load_reg && (!atomic_dat_valid_reg || atomic_dat_ready);
  assign result_turn_next = (result_turn_reg || (sync_fire && (pick_found || result_direct))) && !result_fire;

  always @(posedge clk) begin
    if (!rst_n) begin
      park_reg                <= {SLOTS{1'b0}};
      last_slot_reg           <= {SLOT_W{1'b0}};
      out_free_reg            <= 1'b0;
      atomic_result_ready_reg <= 1'b0;
      result_load_reg         <= 1'b0;
      atomic_dat_valid_reg    <= 1'b0;
      sync_dat_ready_reg      <= 1'b0;
      result_turn_reg         <= 1'b0;
    end else begin
      park_reg <= (park_reg | ({{(SLOTS - 1) {1'b0}}, atomic_result_take && !(result_fire && result_direct)} << result_slot))
                & ~({{(SLOTS - 1) {1'b0}}, result_fire} << done_slot);
      if (result_fire) begin
        last_slot_reg <= done_slot;
      end
      out_free_reg <= out_free_next;
      sync_dat_ready_reg <= out_free_next && !result_turn_next;
      result_turn_reg <= result_turn_next;
      atomic_result_ready_reg <= 1'b1;
      result_load_reg <= result_fire;
      if (result_load_reg || sync_fire) begin
        atomic_dat_valid_reg <= 1'b1;
      end else if (atomic_dat_ready) begin
        atomic_dat_valid_reg <= 1'b0;
      end
    end
  end

  // the flit hid is the slot hid, zero-extended as the tracker does
  function automatic [`BZ_MHID_W-1:0] flit_hid_of;
    input [HID_W-1:0] hid;
    begin
      flit_hid_of            = {`BZ_MHID_W{1'b0}};
      flit_hid_of[HID_W-1:0] = hid;
    end
  endfunction

  always @(posedge clk) begin
    if (atomic_result_take) begin
      park_err_reg[result_slot]                 <= atomic_result_header[`BZ_DAT_ERR];
      park_node_reg[result_slot*NODE_W+:NODE_W] <= atomic_result_header[`BZ_DAT_NODE];
      park_txn_reg[result_slot*TXN_W+:TXN_W]    <= atomic_result_header[`BZ_DAT_TXN];
    end
    if (sync_fire) begin
      atomic_dat_node_reg <= sync_dat_agent;
      atomic_dat_hid_reg  <= `BZ_HID_SYNC;
      atomic_dat_txn_reg  <= sync_dat_txn;
      atomic_dat_err_reg  <= sync_dat_err;
    end else if (result_fire && result_direct) begin
      atomic_dat_node_reg <= atomic_result_header[`BZ_DAT_NODE];
      atomic_dat_hid_reg  <= flit_hid_of(atomic_result_hid);
      atomic_dat_txn_reg  <= atomic_result_header[`BZ_DAT_TXN];
      atomic_dat_err_reg  <= atomic_result_header[`BZ_DAT_ERR];
    end else if (result_fire) begin
      atomic_dat_node_reg <= park_node_reg[done_slot*NODE_W+:NODE_W];
      atomic_dat_hid_reg  <= flit_hid_of(slot_hid_reg[done_slot*HID_W+:HID_W]);
      atomic_dat_txn_reg  <= park_txn_reg[done_slot*TXN_W+:TXN_W];
      atomic_dat_err_reg  <= park_err_reg[done_slot];
    end
    if (sync_fire) begin
      atomic_dat_data_reg <= sync_dat_err ? {WORD_W{1'b0}} : {1'b0, sync_dat_value};
    end else if (result_load_reg) begin
      atomic_dat_data_reg <= atomic_dat_err_reg ? {WORD_W{1'b0}} : old_rd_data;
    end
  end

  reg [`BZ_DAT_W-1:0] flit;

  always @* begin
    flit                   = {`BZ_DAT_W{1'b0}};
    flit[`BZ_DAT_OP]       = `BZ_DAT_COMP_DATA;
    flit[`BZ_DAT_NODE]     = atomic_dat_node_reg;
    flit[`BZ_DAT_HID]      = atomic_dat_hid_reg;
    flit[`BZ_DAT_TXN]      = atomic_dat_txn_reg;
    flit[`BZ_DAT_BEAT]     = 1'b0;
    flit[`BZ_DAT_LAST]     = 1'b1;
    flit[`BZ_DAT_STATE]    = `BZ_GRANT_COPY;
    flit[`BZ_DAT_ERR]      = atomic_dat_err_reg;
    flit[DATA_LSB+:WORD_W] = atomic_dat_data_reg;
  end

  assign atomic_send_ready         = atomic_send_ready_reg;
  assign atomic_exec_ready         = atomic_exec_ready_reg;
  assign atomic_exec_done_valid    = done_reg;
  assign atomic_exec_done_hid      = execute_hid;
  assign atomic_exec_done_changed  = done_changed_reg;
  assign atomic_exec_done_err      = done_err_reg;
  assign atomic_exec_done_deferred = done_deferred_reg;
  assign sync_op_valid             = sync_op_valid_reg;
  assign sync_op_code              = execute_op;
  assign sync_op_agent             = execute_agent;
  assign sync_op_txn               = execute_txn;
  assign sync_op_slice_addr        = execute_slice_addr;
  assign sync_op_word              = execute_offset[BEAT_BIT:WORD_LSB];
  assign sync_op_old               = old_reg;
  assign sync_op_value             = operand_reg[`BZ_SW_VALUE_W-1:0];
  assign sync_op_rd_err            = execute_skip_reg;
  assign sync_dat_ready            = sync_dat_ready_reg;
  assign atomic_read_valid         = atomic_read_valid_reg;
  assign atomic_read_line          = execute_line;
  assign atomic_read_beat          = execute_offset[BEAT_BIT];
  assign atomic_write_valid        = atomic_write_valid_reg;
  assign atomic_write_line         = execute_line;
  assign atomic_write_beat         = execute_offset[BEAT_BIT];
  assign atomic_write_data         = {(LANES) {new_reg}};
  assign atomic_write_strb         = strb_reg;
  assign atomic_result_ready       = atomic_result_ready_reg;
  assign atomic_dat_valid          = atomic_dat_valid_reg;
  assign atomic_dat_flit           = flit;

endmodule
