`include "bz_defs.vh"

module bz_atomic_chk (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              atomic_send_valid,
    input logic                              atomic_send_ready,
    input logic [             `BZ_HID_W-1:0] atomic_send_hid,
    input logic                              atomic_exec_valid,
    input logic                              atomic_exec_ready,
    input logic [             `BZ_HID_W-1:0] atomic_exec_hid,
    input logic                              atomic_result_valid,
    input logic                              atomic_result_ready,
    input logic [             `BZ_HID_W-1:0] atomic_result_hid,
    input logic                              atomic_read_valid,
    input logic                              atomic_read_ready,
    input logic                              atomic_read_rvalid,
    input logic                              atomic_write_valid,
    input logic                              atomic_write_ready,
    input logic [            `BZ_DATA_W-1:0] atomic_write_data,
    input logic [            `BZ_STRB_W-1:0] atomic_write_strb,
    input logic                              atomic_dat_valid,
    input logic                              atomic_dat_ready,
    input logic [             `BZ_DAT_W-1:0] atomic_dat_flit,
    input logic [          `BZ_AT_SLOTS-1:0] slot_valid_reg,
    input logic [          `BZ_AT_SLOTS-1:0] slot_data_reg,
    input logic [`BZ_AT_SLOTS*`BZ_HID_W-1:0] slot_hid_reg,
    input logic [          `BZ_AT_SLOTS-1:0] park_reg,
    input logic                              result_fire,
    input logic [         `BZ_AT_SLOT_W-1:0] done_slot,
    input logic [          `BZ_AT_SLOTS-1:0] wait_reg,
    input logic                              start,
    input logic [         `BZ_AT_SLOT_W-1:0] start_slot,
    input logic [                       2:0] state_reg,
    input logic                              atomic_exec_done_valid,
    input logic                              atomic_exec_done_changed,
    input logic                              atomic_exec_done_err,
    input logic                              atomic_exec_done_deferred,
    input logic                              sync_op_valid,
    input logic                              sync_op_ready,
    input logic [         `BZ_SYNC_OP_W-1:0] sync_op_code,
    input logic [           `BZ_AGENT_W-1:0] sync_op_agent,
    input logic [             `BZ_TXN_W-1:0] sync_op_txn,
    input logic [      `BZ_SLICE_ADDR_W-1:0] sync_op_slice_addr,
    input logic [        `BZ_SW_INDEX_W-1:0] sync_op_word,
    input logic [              `BZ_SW_W-1:0] sync_op_old,
    input logic [        `BZ_SW_VALUE_W-1:0] sync_op_value,
    input logic                              sync_op_rd_err,
    input logic                              sync_done_valid,
    input logic                              sync_dat_valid,
    input logic                              sync_dat_ready,
    input logic [           `BZ_AGENT_W-1:0] sync_dat_agent,
    input logic [             `BZ_TXN_W-1:0] sync_dat_txn,
    input logic                              sync_dat_err,
    input logic [        `BZ_SW_VALUE_W-1:0] sync_dat_value,
    input logic                              execute_sync_reg,
    input logic                              sync_free,
    input logic [         `BZ_AT_SLOT_W-1:0] execute_slot_reg
);

  localparam int SLOTS = `BZ_AT_SLOTS;
  localparam int HID_W = `BZ_HID_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  int unsigned fail_count = 0;

  function automatic void chk_fail(string name);
    fail_count++;
    $error("%s failed", name);
  endfunction

  function automatic bit has_slot(logic [HID_W-1:0] hid);
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_valid_reg[s] && slot_hid_reg[s*HID_W+:HID_W] == hid) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [SLOTS-1:0] slot_sel(logic [HID_W-1:0] hid);
    slot_sel = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_valid_reg[s] && slot_hid_reg[s*HID_W+:HID_W] == hid) slot_sel[s] = 1'b1;
    end
  endfunction

  function automatic bit slots_unique();
    for (int a = 0; a < SLOTS; a++) begin
      for (int b = a + 1; b < SLOTS; b++) begin
        if (slot_valid_reg[a] && slot_valid_reg[b]
            && slot_hid_reg[a*HID_W+:HID_W] == slot_hid_reg[b*HID_W+:HID_W])
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // one slot per hid, reserved before execute and result
  a_slots_unique :
  assert property (slots_unique())
  else chk_fail("a_slots_unique");
  a_atomic_send_new :
  assert property (atomic_send_valid && atomic_send_ready |-> !has_slot(atomic_send_hid))
  else chk_fail("a_atomic_send_new");
  a_atomic_exec_slot :
  assert property (atomic_exec_valid && atomic_exec_ready |-> has_slot(atomic_exec_hid))
  else chk_fail("a_atomic_exec_slot");
  a_atomic_result_slot :
  assert property (atomic_result_valid && atomic_result_ready |-> has_slot(atomic_result_hid))
  else chk_fail("a_atomic_result_slot");

  // a slot is freed only once its AtomicData is in, so a late operand never finds a reused slot
  // A fall caused by a reset at the previous edge is left out, because the property is disabled
  // only while rst_n is low.
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_free_with_operand :
    assert property ($past(rst_n) && $fell(slot_valid_reg[s]) |-> $past(slot_data_reg[s]))
    else chk_fail("a_free_with_operand");
  end

  // the execute port never waits, and an operation starts only with its operand in
  a_atomic_exec_open :
  assert property (atomic_exec_valid |-> atomic_exec_ready)
  else chk_fail("a_atomic_exec_open");
  a_atomic_exec_once :
  assert property (atomic_exec_valid && atomic_exec_ready |-> !(|(wait_reg & slot_sel(
      atomic_exec_hid
  ))))
  else chk_fail("a_atomic_exec_once");
  a_wait_slot :
  assert property ((wait_reg & ~slot_valid_reg) == '0)
  else chk_fail("a_wait_slot");
  a_start_operand :
  assert property (start |-> wait_reg[start_slot] && slot_data_reg[start_slot])
  else chk_fail("a_start_operand");
  a_atomic_result_executed :
  assert property (atomic_result_valid && atomic_result_ready |-> !(|(wait_reg & slot_sel(
      atomic_result_hid
  ))))
  else chk_fail("a_atomic_result_executed");

  // the result port never waits, and a result whose AtomicData is owed blocks only itself
  a_atomic_result_open :
  assert property (atomic_result_valid |-> atomic_result_ready)
  else chk_fail("a_atomic_result_open");
  a_atomic_result_parked :
  assert property (atomic_result_valid && atomic_result_ready |-> !(|(park_reg & slot_sel(
      atomic_result_hid
  ))))
  else chk_fail("a_atomic_result_parked");
  a_result_operand :
  assert property (result_fire |-> slot_data_reg[done_slot])
  else chk_fail("a_result_operand");

  // A result with its operand in waits for at most the other slots, three cycles each and two more
  // for a sync value between two results, counted over the cycles in which CompData is not held
  // back by the egress.
  localparam int RES_BOUND = 5 * SLOTS;

  for (genvar s = 0; s < SLOTS; s++) begin : g_res
    int unsigned wait_count;

    always_ff @(posedge clk) begin
      if (!rst_n || (result_fire && done_slot == s)) begin
        wait_count <= 0;
      end else if (park_reg[s] && slot_data_reg[s] && !(atomic_dat_valid && !atomic_dat_ready)) begin
        wait_count <= wait_count + 1;
      end
    end

    a_result_leaves :
    assert property (wait_count < RES_BOUND)
    else chk_fail("a_result_leaves");
  end

  // An operation with its operand in starts at once on an idle unit, and otherwise after at most
  // the other slots, six cycles each, counted over the cycles in which the data buffer does not
  // hold the unit back.
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_DATA = 3'd2;
  localparam int OP_CYCLES = 6;
  localparam int START_BOUND = OP_CYCLES * (SLOTS - 1);

  logic [SLOTS-1:0] start_ready;
  logic             unit_held;

  assign start_ready = wait_reg & slot_data_reg;
  localparam logic [2:0] ST_SYNC = 3'd6;
  localparam logic [2:0] ST_WAIT = 3'd7;

  // a word operation of bz_sync holds the unit for as long as its walk takes
  assign unit_held = (atomic_read_valid && !atomic_read_ready) ||
      (atomic_write_valid && !atomic_write_ready) || (state_reg == ST_DATA && !atomic_read_rvalid) ||
      state_reg == ST_SYNC || state_reg == ST_WAIT;

  a_start_when_idle :
  assert property (state_reg == ST_IDLE && start_ready != '0 |-> start)
  else chk_fail("a_start_when_idle");

  for (genvar s = 0; s < SLOTS; s++) begin : g_start
    int unsigned start_count;

    always_ff @(posedge clk) begin
      if (!rst_n || !start_ready[s] || (start && start_slot == s)) begin
        start_count <= 0;
      end else if (!unit_held) begin
        start_count <= start_count + 1;
      end
    end

    a_start_in_bound :
    assert property (start_count <= START_BOUND)
    else chk_fail("a_start_in_bound");
  end

  // handshakes toward the data buffer and the egress
  a_atomic_read_stable :
  assert property (atomic_read_valid && !atomic_read_ready |=> atomic_read_valid)
  else chk_fail("a_atomic_read_stable");
  a_atomic_read_rvalid :
  assert property (atomic_read_rvalid |-> $past(atomic_read_valid && atomic_read_ready))
  else chk_fail("a_atomic_read_rvalid");
  a_atomic_write_stable :
  assert property (atomic_write_valid && !atomic_write_ready |=> atomic_write_valid && $stable(
      atomic_write_data
  ) && $stable(
      atomic_write_strb
  ))
  else chk_fail("a_atomic_write_stable");
  a_atomic_write_strobes :
  assert property (atomic_write_valid |-> $countones(
      atomic_write_strb
  ) == 4 || $countones(
      atomic_write_strb
  ) == 8)
  else chk_fail("a_atomic_write_strobes");
  a_atomic_dat_stable :
  assert property (atomic_dat_valid && !atomic_dat_ready |=> atomic_dat_valid && $stable(
      atomic_dat_flit
  ))
  else chk_fail("a_atomic_dat_stable");
  a_atomic_dat_err_zero :
  assert property (atomic_dat_valid && atomic_dat_flit[`BZ_DAT_ERR] |-> atomic_dat_flit[`BZ_DAT_DATA] == '0)
  else chk_fail("a_atomic_dat_err_zero");
  a_atomic_dat_single :
  assert property (atomic_dat_valid |-> atomic_dat_flit[`BZ_DAT_LAST] && !atomic_dat_flit[`BZ_DAT_BEAT])
  else chk_fail("a_atomic_dat_single");

  // word operations: one outstanding, fields held from the request to the result
  logic sync_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) sync_busy <= 1'b0;
    else if (sync_op_valid && sync_op_ready) sync_busy <= 1'b1;
    else if (sync_done_valid) sync_busy <= 1'b0;
  end

  a_sync_op_stable :
  assert property (sync_op_valid && !sync_op_ready |=> sync_op_valid)
  else chk_fail("a_sync_op_stable");
  a_sync_op_single :
  assert property (sync_op_valid |-> !sync_busy)
  else chk_fail("a_sync_op_single");
  a_sync_op_held :
  assert property ((sync_op_valid || sync_busy) && !sync_done_valid |=> $stable(
      {sync_op_code, sync_op_agent, sync_op_txn, sync_op_slice_addr, sync_op_word, sync_op_rd_err}
  ) && $stable(
      {sync_op_old, sync_op_value}
  ))
  else chk_fail("a_sync_op_held");
  a_sync_done_expected :
  assert property (sync_done_valid |-> sync_busy && state_reg == ST_WAIT)
  else chk_fail("a_sync_done_expected");
  // the skip flag toward the sync unit is control state and leaves reset clear
  a_sync_rd_err_reset :
  assert property ($past(!rst_n) |-> !sync_op_rd_err)
  else chk_fail("a_sync_rd_err_reset");
  a_sync_op_from_sync :
  assert property (sync_op_valid |-> execute_sync_reg && state_reg == ST_SYNC)
  else chk_fail("a_sync_op_from_sync");

  // execute results: an atomic always writes and never defers, and a sync slot is freed at its result
  a_atomic_done_fields :
  assert property (atomic_exec_done_valid && !execute_sync_reg |-> atomic_exec_done_changed &&
      !atomic_exec_done_err && !atomic_exec_done_deferred)
  else chk_fail("a_atomic_done_fields");
  a_sync_done_free :
  assert property (atomic_exec_done_valid && execute_sync_reg |-> sync_free &&
      slot_valid_reg[execute_slot_reg])
  else chk_fail("a_sync_done_free");
  a_sync_comp_deferred :
  assert property (atomic_exec_done_valid && atomic_exec_done_deferred |-> !atomic_exec_done_err)
  else chk_fail("a_sync_comp_deferred");

  // sync values leave as single CompData flits under hid 0x7F
  a_sync_dat_stable :
  assert property (sync_dat_valid && !sync_dat_ready |=> sync_dat_valid && $stable(
      {sync_dat_agent, sync_dat_txn, sync_dat_err, sync_dat_value}
  ))
  else chk_fail("a_sync_dat_stable");
  a_sync_dat_flit :
  assert property (sync_dat_valid && sync_dat_ready |=> atomic_dat_valid &&
      atomic_dat_flit[`BZ_DAT_OP] == `BZ_DAT_COMP_DATA &&
      atomic_dat_flit[`BZ_DAT_HID] == `BZ_HID_SYNC &&
      atomic_dat_flit[`BZ_DAT_NODE] == $past(
      sync_dat_agent
  ) && atomic_dat_flit[`BZ_DAT_TXN] == $past(
      sync_dat_txn
  ) && atomic_dat_flit[`BZ_DAT_ERR] == $past(
      sync_dat_err
  ) && atomic_dat_flit[`BZ_DAT_STATE] == `BZ_GRANT_COPY && atomic_dat_flit[`BZ_DAT_DATA] == ($past(
      sync_dat_err
  ) ? '0 : {{(`BZ_DATA_W - `BZ_SW_VALUE_W) {1'b0}}, $past(
      sync_dat_value
  )}))
  else chk_fail("a_sync_dat_flit");
  a_sync_dat_not_atomic :
  assert property (sync_dat_valid && sync_dat_ready |-> !result_fire)
  else chk_fail("a_sync_dat_not_atomic");

endmodule

bind bz_atomic bz_atomic_chk u_bz_atomic_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .atomic_send_valid        (atomic_send_valid),
    .atomic_send_ready        (atomic_send_ready),
    .atomic_send_hid          (atomic_send_hid),
    .atomic_exec_valid        (atomic_exec_valid),
    .atomic_exec_ready        (atomic_exec_ready),
    .atomic_exec_hid          (atomic_exec_hid),
    .atomic_result_valid      (atomic_result_valid),
    .atomic_result_ready      (atomic_result_ready),
    .atomic_result_hid        (atomic_result_hid),
    .atomic_read_valid        (atomic_read_valid),
    .atomic_read_ready        (atomic_read_ready),
    .atomic_read_rvalid       (atomic_read_rvalid),
    .atomic_write_valid       (atomic_write_valid),
    .atomic_write_ready       (atomic_write_ready),
    .atomic_write_data        (atomic_write_data),
    .atomic_write_strb        (atomic_write_strb),
    .atomic_dat_valid         (atomic_dat_valid),
    .atomic_dat_ready         (atomic_dat_ready),
    .atomic_dat_flit          (atomic_dat_flit),
    .slot_valid_reg           (slot_valid_reg),
    .slot_data_reg            (slot_data_reg),
    .slot_hid_reg             (slot_hid_reg),
    .park_reg                 (park_reg),
    .result_fire              (result_fire),
    .done_slot                (done_slot),
    .wait_reg                 (wait_reg),
    .start                    (start),
    .start_slot               (start_slot),
    .state_reg                (state_reg),
    .atomic_exec_done_valid   (atomic_exec_done_valid),
    .atomic_exec_done_changed (atomic_exec_done_changed),
    .atomic_exec_done_err     (atomic_exec_done_err),
    .atomic_exec_done_deferred(atomic_exec_done_deferred),
    .sync_op_valid            (sync_op_valid),
    .sync_op_ready            (sync_op_ready),
    .sync_op_code             (sync_op_code),
    .sync_op_agent            (sync_op_agent),
    .sync_op_txn              (sync_op_txn),
    .sync_op_slice_addr       (sync_op_slice_addr),
    .sync_op_word             (sync_op_word),
    .sync_op_old              (sync_op_old),
    .sync_op_value            (sync_op_value),
    .sync_op_rd_err           (sync_op_rd_err),
    .sync_done_valid          (sync_done_valid),
    .sync_dat_valid           (sync_dat_valid),
    .sync_dat_ready           (sync_dat_ready),
    .sync_dat_agent           (sync_dat_agent),
    .sync_dat_txn             (sync_dat_txn),
    .sync_dat_err             (sync_dat_err),
    .sync_dat_value           (sync_dat_value),
    .execute_sync_reg         (execute_sync_reg),
    .sync_free                (sync_free),
    .execute_slot_reg         (execute_slot_reg)
);
