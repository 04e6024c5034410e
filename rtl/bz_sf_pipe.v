`include "bz_defs.vh"

module bz_sf_pipe (
    input  wire                                      clk,
    input  wire                                      rst_n,
    output wire                                      init_done,
    input  wire                                      lookup_valid,
    output wire                                      lookup_ready,
    input  wire [                    `BZ_SFOP_W-1:0] lookup_op,
    input  wire [                     `BZ_HID_W-1:0] lookup_hid,
    input  wire [              `BZ_SLICE_ADDR_W-1:0] lookup_slice_addr,
    input  wire [                      `BZ_OP_W-1:0] lookup_req_op,
    input  wire [                   `BZ_AGENT_W-1:0] lookup_agent,
    input  wire [                    `BZ_KIND_W-1:0] lookup_kind,
    input  wire                                      lookup_waiter,
    output wire                                      lookup_held,
    output wire                                      f1_valid,
    output wire [                     `BZ_HID_W-1:0] f1_hid,
    output wire [                  `BZ_SET_BITS-1:0] f1_set,
    input  wire                                      f1_way_block,
    input  wire                                      f1_recall_block,
    output wire                                      f2_valid,
    output wire [                     `BZ_HID_W-1:0] f2_hid,
    output wire [                  `BZ_SET_BITS-1:0] f2_set,
    output wire                                      f3_valid,
    output wire [                     `BZ_HID_W-1:0] f3_hid,
    output wire [                    `BZ_SFST_W-1:0] f3_status,
    output wire [               `BZ_RECALL_BITS-1:0] f3_recall_idx,
    output wire [                     `BZ_ACT_W-1:0] f3_action,
    output wire [                   `BZ_GRANT_W-1:0] f3_grant,
    output wire [                      `BZ_ST_W-1:0] f3_state,
    output wire [                   `BZ_AGENT_W-1:0] f3_owner,
    output wire [                   `BZ_AGENT_W-1:0] f3_pointer1,
    output wire                                      f3_pointer1_valid,
    output wire [                    `BZ_GROUPS-1:0] f3_vector,
    output wire [                  `BZ_SNPCNT_W-1:0] f3_snp_count,
    output wire [                  `BZ_SET_BITS-1:0] f3_set,
    output wire [                     `BZ_WAY_W-1:0] f3_way,
    output wire                                      f3_alloc,
    output wire [     `BZ_TRK_GROUPS*`BZ_SFST_W-1:0] f3_status_group,
    output wire [`BZ_TRK_GROUPS*`BZ_RECALL_BITS-1:0] f3_recall_idx_group,
    output wire [      `BZ_TRK_GROUPS*`BZ_ACT_W-1:0] f3_action_group,
    output wire [    `BZ_TRK_GROUPS*`BZ_GRANT_W-1:0] f3_grant_group,
    output wire [   `BZ_TRK_GROUPS*`BZ_SNPCNT_W-1:0] f3_snp_count_group,
    output wire [                `BZ_TRK_GROUPS-1:0] f3_alloc_group,
    input  wire                                      release_valid,
    input  wire [                     `BZ_HID_W-1:0] release_hid,
    input  wire [                  `BZ_RECALL_N-1:0] recall_free,
    input  wire [                  `BZ_RECALL_N-1:0] recall_valid,
    input  wire [ `BZ_RECALL_N*`BZ_SLICE_ADDR_W-1:0] recall_slice_addr,
    output wire                                      victim_valid,
    output wire [               `BZ_RECALL_BITS-1:0] victim_idx,
    output wire [              `BZ_SLICE_ADDR_W-1:0] victim_slice_addr,
    output wire [                      `BZ_ST_W-1:0] victim_state,
    output wire [                 `BZ_SHARERS_W-1:0] victim_sharers,
    output wire                                      ecc_valid,
    output wire                                      ecc_double,
    output wire [                  `BZ_SET_BITS-1:0] ecc_set,
    output wire [                     `BZ_WAY_W-1:0] ecc_way,
    input  wire                                      inj_valid,
    input  wire [                     `BZ_ECC_W-1:0] inj_mask,
    output wire                                      inj_done,
    input  wire                                      scrub_enable,
    input  wire [                              15:0] scrub_interval,
    output wire [                  `BZ_SET_BITS-1:0] scrub_set,
    output wire                                      scrub_pass,
    input  wire                                      drain_active,
    input  wire [                    `BZ_GROUPS-1:0] drain_mask,
    input  wire                                      walk_start,
    output wire                                      walk_end,
    output wire [                  `BZ_SET_BITS-1:0] walk_set,
    output wire                                      walk_hit_valid,
    input  wire                                      walk_hit_ready,
    output wire [              `BZ_SLICE_ADDR_W-1:0] walk_hit_slice_addr,
    output wire                                      coarse_evt,
    output wire                                      hit_evt,
    output wire                                      miss_evt,
    output wire                                      wait_way_evt,
    output wire                                      wait_recall_evt
);

  localparam SET_BITS = `BZ_SET_BITS;
  localparam BANK_BITS = `BZ_BANK_BITS;
  localparam ROW_ADDR_W = SET_BITS - BANK_BITS;
  localparam SLICE_ADDR_W = `BZ_SLICE_ADDR_W;
  localparam TAG_W = `BZ_TAG_W;
  localparam HID_W = `BZ_HID_W;
  localparam WAYS = `BZ_SF_WAYS;
  localparam WAY_W = `BZ_WAY_W;
  localparam ENTRY_W = `BZ_ENT_W;
  localparam DATA_W = `BZ_ENT_DATA_W;
  localparam ECC_W = `BZ_ECC_W;
  localparam ROW_W = `BZ_ROW_W;
  localparam STATE_W = `BZ_ST_W;
  localparam SHARERS_W = `BZ_SHARERS_W;
  localparam RECALL_N = `BZ_RECALL_N;
  localparam RECALL_BITS = `BZ_RECALL_BITS;
  localparam STATE_LSB = SHARERS_W;
  localparam AGENT_W = `BZ_AGENT_W;
  localparam GROUP_W = `BZ_GROUP_W;
  localparam [SET_BITS-1:0] SET_LAST = {SET_BITS{1'b1}};
  localparam [ROW_ADDR_W-1:0] INIT_LAST = {ROW_ADDR_W{1'b1}};

  // init walk
  reg [ROW_ADDR_W-1:0] init_row_reg;
  reg                  init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_row_reg  <= {ROW_ADDR_W{1'b0}};
      init_done_reg <= 1'b0;
    end else if (!init_done_reg) begin
      init_row_reg  <= init_row_reg + {{(ROW_ADDR_W - 1) {1'b0}}, 1'b1};
      init_done_reg <= (init_row_reg == INIT_LAST);
    end
  end

  assign init_done = init_done_reg;

  // F4 write registers, needed early for the bank conflict and the bypasses
  reg                 f4_wr_reg;
  reg                 f4_fix_reg;
  reg  [SET_BITS-1:0] f4_set_reg;
  reg  [   ROW_W-1:0] f4_row_reg;

  // F0: bank address from a forced background read, the hold, a new lookup or a background read
  wire [SET_BITS-1:0] lookup_set;
  wire [   TAG_W-1:0] lookup_tag;
  wire [   ECC_W-1:0] lookup_tag_check;
  wire                lookup_take;
  wire                lookup_conflict;
  wire                hold_conflict;
  wire                hold_read;
  wire                hold_next;
  wire                background_conflict;
  wire                background_fire;
  wire                background_walk;
  wire [SET_BITS-1:0] background_set;
  wire [   WAY_W-1:0] background_from;
  wire                force_slot;
  wire                force_next;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker only
  wire                scrub_fire;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lookup_set = lookup_slice_addr[SET_BITS-1:0];
  assign lookup_tag = lookup_slice_addr[SLICE_ADDR_W-1:SET_BITS];

  // F0 hold: a taken lookup whose bank F4 writes reads in a later cycle
  reg                    lookup_ready_reg;
  reg                    lookup_hold_valid_reg;
  reg [       HID_W-1:0] hold_hid_reg;
  reg [SLICE_ADDR_W-1:0] hold_slice_addr_reg;
  reg [  `BZ_SFOP_W-1:0] hold_op_reg;
  reg [    `BZ_OP_W-1:0] hold_req_op_reg;
  reg [ `BZ_AGENT_W-1:0] hold_agent_reg;
  reg [  `BZ_KIND_W-1:0] hold_kind_reg;
  reg                    hold_waiter_reg;
  reg [       ECC_W-1:0] hold_tag_check_reg;

  generate
    if (BANK_BITS == 0) begin : g_conflict_one
      assign lookup_conflict = f4_wr_reg;
      assign hold_conflict = f4_wr_reg;
      assign background_conflict = f4_wr_reg;
    end else begin : g_conflict_multi
      assign lookup_conflict = f4_wr_reg && (f4_set_reg[BANK_BITS-1:0] == lookup_set[BANK_BITS-1:0]);
      assign hold_conflict = f4_wr_reg && (f4_set_reg[BANK_BITS-1:0] == hold_slice_addr_reg[BANK_BITS-1:0]);
      assign background_conflict = f4_wr_reg && (f4_set_reg[BANK_BITS-1:0] == background_set[BANK_BITS-1:0]);
    end
  endgenerate

  // a forced read whose own bank is written leaves the slot to the held lookup and stays forced
  assign lookup_take = lookup_valid && lookup_ready_reg;
  assign hold_read = lookup_hold_valid_reg && !hold_conflict && (!force_slot || background_conflict);
  assign hold_next = lookup_hold_valid_reg ? !hold_read : (lookup_take && lookup_conflict);

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_ready_reg      <= 1'b0;
      lookup_hold_valid_reg <= 1'b0;
    end else begin
      lookup_ready_reg      <= init_done_reg && !hold_next && !force_next;
      lookup_hold_valid_reg <= hold_next;
    end
  end

  always @(posedge clk) begin
    if (lookup_take) begin
      hold_hid_reg        <= lookup_hid;
      hold_slice_addr_reg <= lookup_slice_addr;
      hold_op_reg         <= lookup_op;
      hold_req_op_reg     <= lookup_req_op;
      hold_agent_reg      <= lookup_agent;
      hold_kind_reg       <= lookup_kind;
      hold_waiter_reg     <= lookup_waiter;
      hold_tag_check_reg  <= lookup_tag_check;
    end
  end

  assign lookup_ready = lookup_ready_reg;
  assign lookup_held  = lookup_hold_valid_reg;

  // F0: scrub and drain walk reads in slots with no lookup, or in a forced slot
  reg                     f2_walk_reg;
  reg  [       WAY_W-1:0] f2_from_reg;
  reg  [       ROW_W-1:0] f2_row_reg;
  reg  [SLICE_ADDR_W-1:0] f2_slice_addr_reg;
  reg                     f2_valid_reg;
  wire                    any_err;

  bz_sf_walk u_walk (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (init_done_reg),
      .lookup_present     (lookup_hold_valid_reg || lookup_take),
      .background_conflict(background_conflict),
      .background_fire    (background_fire),
      .background_walk    (background_walk),
      .background_set     (background_set),
      .background_from    (background_from),
      .force_slot         (force_slot),
      .force_next         (force_next),
      .scrub_enable       (scrub_enable),
      .scrub_interval     (scrub_interval),
      .scrub_set          (scrub_set),
      .result_valid       (f2_valid_reg && f2_walk_reg),
      .result_set         (f2_slice_addr_reg[SET_BITS-1:0]),
      .result_from        (f2_from_reg),
      .result_err         (any_err),
      .result_row         (f2_row_reg),
      .drain_mask         (drain_mask),
      .walk_start         (walk_start),
      .walk_end           (walk_end),
      .walk_set           (walk_set),
      .walk_hit_valid     (walk_hit_valid),
      .walk_hit_ready     (walk_hit_ready),
      .walk_hit_slice_addr(walk_hit_slice_addr)
  );

  assign scrub_fire = background_fire && !background_walk;

  bz_sf_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_tag_enc (
      .data ({lookup_tag, {(DATA_W - TAG_W) {1'b0}}}),
      .check(lookup_tag_check)
  );

  // F1 registers
  reg                    f1_valid_reg;
  reg                    f1_lookup_reg;
  reg [       HID_W-1:0] f1_hid_reg;
  reg [SLICE_ADDR_W-1:0] f1_slice_addr_reg;
  reg [  `BZ_SFOP_W-1:0] f1_op_reg;
  reg [    `BZ_OP_W-1:0] f1_req_op_reg;
  reg [ `BZ_AGENT_W-1:0] f1_agent_reg;
  reg [  `BZ_KIND_W-1:0] f1_kind_reg;
  reg                    f1_waiter_reg;
  reg [       ECC_W-1:0] f1_tag_check_reg;
  reg                    f1_scrub_reg;
  reg                    f1_walk_reg;
  reg [       WAY_W-1:0] f1_from_reg;

  // background reads (scrub and drain walk) are marked as scrub from here on
  always @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_reg  <= 1'b0;
      f1_lookup_reg <= 1'b0;
      f1_scrub_reg  <= 1'b0;
      f1_walk_reg   <= 1'b0;
    end else begin
      f1_valid_reg  <= (lookup_take && !lookup_conflict) || hold_read || background_fire;
      f1_lookup_reg <= (lookup_take && !lookup_conflict) || hold_read;
      f1_scrub_reg  <= background_fire;
      f1_walk_reg   <= background_fire && background_walk;
    end
  end

  // every taken lookup is written here, and only the valid bit looks at the bank compare
  always @(posedge clk) begin
    if (hold_read) begin
      f1_hid_reg        <= hold_hid_reg;
      f1_slice_addr_reg <= hold_slice_addr_reg;
      f1_op_reg         <= hold_op_reg;
      f1_req_op_reg     <= hold_req_op_reg;
      f1_agent_reg      <= hold_agent_reg;
      f1_kind_reg       <= hold_kind_reg;
      f1_waiter_reg     <= hold_waiter_reg;
      f1_tag_check_reg  <= hold_tag_check_reg;
    end else if (lookup_take) begin
      f1_hid_reg        <= lookup_hid;
      f1_slice_addr_reg <= lookup_slice_addr;
      f1_op_reg         <= lookup_op;
      f1_req_op_reg     <= lookup_req_op;
      f1_agent_reg      <= lookup_agent;
      f1_kind_reg       <= lookup_kind;
      f1_waiter_reg     <= lookup_waiter;
      f1_tag_check_reg  <= lookup_tag_check;
    end else if (background_fire) begin
      f1_slice_addr_reg <= {{TAG_W{1'b0}}, background_set};
      f1_from_reg <= background_from;
    end
  end

  assign f1_valid = f1_lookup_reg;
  assign f1_hid   = f1_hid_reg;
  assign f1_set   = f1_slice_addr_reg[SET_BITS-1:0];

  // banks, the macro drops a read of the bank it writes
  wire [   ROW_W-1:0] bank_row;
  wire [SET_BITS-1:0] bank_rd_set;

  assign bank_rd_set = (force_slot && !background_conflict) ? background_set :
                       lookup_hold_valid_reg ? hold_slice_addr_reg[SET_BITS-1:0] :
                       lookup_take ? lookup_set : background_set;

  bz_sf_bank u_bank (
      .clk   (clk),
      .rst_n (rst_n),
      .rd_en (lookup_take || hold_read || background_fire),
      .rd_set(bank_rd_set),
      .wr_en (f4_wr_reg),
      .wr_all(!init_done_reg),
      .wr_set(init_done_reg ? f4_set_reg : {init_row_reg, {BANK_BITS{1'b0}}}),
      .wr_row(init_done_reg ? f4_row_reg : {ROW_W{1'b0}}),
      .rd_row(bank_row)
  );

  // F1: row out, bypass from an older same-set write in F4, compare and syndromes
  wire [     ROW_W-1:0] f1_row;
  wire [      WAYS-1:0] f1_hit;
  wire [WAYS*ECC_W-1:0] f1_syndrome;
  wire [  RECALL_N-1:0] f1_recall_match;

  assign f1_row = (f4_wr_reg && (f4_set_reg == f1_set)) ? f4_row_reg : bank_row;

  // busy ways of the set, read at F1 and completed at F2 and F3 from the newer holds
  wire [WAYS-1:0] f1_busy;

  // F1: copy request of a drained agent
  wire f1_copy_op;
  wire f1_drained;

  assign f1_copy_op = (f1_op_reg == `BZ_SFOP_LOOKUP)
                    && ((f1_req_op_reg == `BZ_OP_RD_SHARED) || (f1_req_op_reg == `BZ_OP_RD_UNIQUE)
                        || (f1_req_op_reg == `BZ_OP_UPGRADE));
  assign f1_drained = drain_active && f1_copy_op && drain_mask[f1_agent_reg[AGENT_W-1-:GROUP_W]];

  bz_sf_compare u_compare (
      .entries          (f1_row[WAYS*ENTRY_W-1:0]),
      .tag              (f1_slice_addr_reg[SLICE_ADDR_W-1:SET_BITS]),
      .slice_addr       (f1_slice_addr_reg),
      .recall_valid     (recall_valid),
      .recall_slice_addr(recall_slice_addr),
      .hit              (f1_hit),
      .syndrome         (f1_syndrome),
      .recall_match     (f1_recall_match)
  );

  // F1: entries whose two pointers name one agent, kept off the F2 snoop count path
  wire [WAYS-1:0] f1_pointers_same;

  genvar p;
  generate
    for (p = 0; p < WAYS; p = p + 1) begin : g_pointers_same
      assign f1_pointers_same[p] = f1_row[p*ENTRY_W+AGENT_W+:AGENT_W] == f1_row[p*ENTRY_W+:AGENT_W];
    end
  endgenerate

  // F2 registers
  reg [      HID_W-1:0] f2_hid_reg;
  reg [ `BZ_SFOP_W-1:0] f2_op_reg;
  reg [   `BZ_OP_W-1:0] f2_req_op_reg;
  reg [`BZ_AGENT_W-1:0] f2_agent_reg;
  reg [ `BZ_KIND_W-1:0] f2_kind_reg;
  reg                   f2_waiter_reg;
  reg [      ECC_W-1:0] f2_tag_check_reg;
  reg [ WAYS*ECC_W-1:0] f2_syndrome_reg;
  reg [       WAYS-1:0] f2_hit_reg;
  reg [       WAYS-1:0] f2_pointers_same_reg;
  reg [   RECALL_N-1:0] f2_recall_match_reg;
  reg                   f2_way_block_reg;
  reg                   f2_recall_block_reg;
  reg [       WAYS-1:0] f2_busy_reg;
  reg                   f2_scrub_reg;
  reg                   f2_lookup_reg;
  reg                   f2_drained_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f2_valid_reg  <= 1'b0;
      f2_lookup_reg <= 1'b0;
      f2_scrub_reg  <= 1'b0;
      f2_walk_reg   <= 1'b0;
    end else begin
      f2_valid_reg  <= f1_valid_reg;
      f2_lookup_reg <= f1_lookup_reg;
      f2_scrub_reg  <= f1_valid_reg && f1_scrub_reg;
      f2_walk_reg   <= f1_valid_reg && f1_walk_reg;
    end
  end

  always @(posedge clk) begin
    if (f1_valid_reg) begin
      f2_hid_reg           <= f1_hid_reg;
      f2_slice_addr_reg    <= f1_slice_addr_reg;
      f2_op_reg            <= f1_op_reg;
      f2_req_op_reg        <= f1_req_op_reg;
      f2_agent_reg         <= f1_agent_reg;
      f2_kind_reg          <= f1_kind_reg;
      f2_waiter_reg        <= f1_waiter_reg;
      f2_tag_check_reg     <= f1_tag_check_reg;
      f2_row_reg           <= f1_row;
      f2_syndrome_reg      <= f1_syndrome;
      f2_hit_reg           <= f1_scrub_reg ? {WAYS{1'b0}} : f1_hit;
      f2_pointers_same_reg <= f1_pointers_same;
      f2_recall_match_reg  <= f1_recall_match;
      f2_way_block_reg     <= f1_way_block;
      f2_recall_block_reg  <= f1_recall_block;
      f2_busy_reg          <= f1_busy;
      f2_drained_reg       <= f1_drained;
      f2_from_reg          <= f1_from_reg;
    end
  end

  // F3 and F4 registers used by F2
  reg                     f3_valid_reg;
  reg                     f3_fix_reg;
  reg                     f3_alloc_reg;
  reg                     f3_held_reg;
  reg                     f3_unheld_reg;
  reg  [       WAY_W-1:0] f3_hit_way_reg;
  reg  [    SET_BITS-1:0] f3_set_reg;
  reg                     f4_alloc_reg;
  reg                     f4_held_reg;
  reg                     f4_entry_reg;
  reg  [       WAY_W-1:0] f4_way_reg;
  reg                     f4_victim_valid_reg;
  reg  [ RECALL_BITS-1:0] f4_victim_idx_reg;
  reg  [SLICE_ADDR_W-1:0] f4_victim_slice_addr_reg;
  reg                     f5_victim_valid_reg;
  reg  [ RECALL_BITS-1:0] f5_victim_idx_reg;
  reg  [SLICE_ADDR_W-1:0] f5_victim_slice_addr_reg;

  // F2: errors, correction and log
  wire [    SET_BITS-1:0] f2_access_set;
  wire [WAYS*ENTRY_W-1:0] fixed_row;
  wire [        WAYS-1:0] f2_err_way;
  wire                    ecc_repeat;

  assign f2_access_set = f2_slice_addr_reg[SET_BITS-1:0];
  assign ecc_repeat = (f3_valid_reg && f3_fix_reg && (f3_set_reg == f2_access_set))
                    || (f4_wr_reg && f4_fix_reg && (f4_set_reg == f2_access_set));

  bz_sf_ecc_row u_ecc_row (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid     (f2_valid_reg),
      .row       (f2_row_reg),
      .syndrome  (f2_syndrome_reg),
      .set       (f2_access_set),
      .repeat_err(ecc_repeat),
      .fixed_row (fixed_row),
      .err_way   (f2_err_way),
      .any_err   (any_err),
      .ecc_valid (ecc_valid),
      .ecc_double(ecc_double),
      .ecc_set   (ecc_set),
      .ecc_way   (ecc_way)
  );

  // F2: hit entry
  reg     [WAY_W-1:0] hit_way;
  wire                hit_any;
  integer             hit_index;

  always @* begin
    hit_way = {WAY_W{1'b0}};
    for (hit_index = WAYS - 1; hit_index >= 0; hit_index = hit_index - 1) begin
      if (f2_hit_reg[hit_index]) begin
        hit_way = hit_index[WAY_W-1:0];
      end
    end
  end

  assign hit_any = |f2_hit_reg;

  reg     [STATE_W+SHARERS_W-1:0] hit_entry;
  integer                         entry_index;
  wire    [          STATE_W-1:0] old_state;
  wire    [        SHARERS_W-1:0] old_sharers;

  // one-hot select, a tag hits at most one valid way, so the decision does not wait for the encoder
  always @* begin
    hit_entry = {(STATE_W + SHARERS_W) {1'b0}};
    for (entry_index = 0; entry_index < WAYS; entry_index = entry_index + 1) begin
      hit_entry = hit_entry
                | (f2_row_reg[entry_index*ENTRY_W+:STATE_W+SHARERS_W] & {(STATE_W + SHARERS_W) {f2_hit_reg[entry_index]}});
    end
  end

  assign old_state   = hit_any ? hit_entry[STATE_LSB+:STATE_W] : `BZ_ST_INV;
  assign old_sharers = hit_any ? hit_entry[SHARERS_W-1:0] : {SHARERS_W{1'b0}};

  wire hit_pointers_same = |(f2_hit_reg & f2_pointers_same_reg);

  // F2: transaction table
  wire [`BZ_SFST_W-1:0] f2_status;
  wire [RECALL_BITS-1:0] f2_recall_idx;
  wire [`BZ_ACT_W-1:0] f2_action;
  wire [`BZ_GRANT_W-1:0] f2_grant;
  wire [`BZ_SNPCNT_W-1:0] f2_snp_count;
  wire f2_alloc;
  wire [STATE_W-1:0] new_state;
  wire [SHARERS_W-1:0] new_sharers;
  wire [STATE_W-1:0] out_state;
  wire [SHARERS_W-1:0] out_sharers;
  wire keep;
  wire touch;
  wire write;

  bz_sf_decide u_decide (
      .op           (f2_op_reg),
      .req_op       (f2_req_op_reg),
      .kind         (f2_kind_reg),
      .agent        (f2_agent_reg),
      .drained      (f2_drained_reg),
      .mask         (drain_mask),
      .hit          (hit_any),
      .state        (old_state),
      .sharers      (old_sharers),
      .pointers_same(hit_pointers_same),
      .action       (f2_action),
      .grant        (f2_grant),
      .snp_count    (f2_snp_count),
      .new_state    (new_state),
      .new_sharers  (new_sharers),
      .out_state    (out_state),
      .out_sharers  (out_sharers),
      .keep         (keep),
      .touch        (touch),
      .write        (write)
  );

  // F2: lines under recall, can-allocate check and outcome
  wire [WAYS-1:0] f2_busy;
  wire            alloc_need;
  wire            f2_line_match;
  wire            f2_ok;
  wire            f2_hit_ok;

  bz_sf_outcome u_outcome (
      .slice_addr          (f2_slice_addr_reg),
      .row                 (f2_row_reg),
      .any_err             (any_err),
      .hit_any             (hit_any),
      .keep                (keep),
      .waiter              (f2_waiter_reg),
      .way_block           (f2_way_block_reg),
      .recall_block        (f2_recall_block_reg),
      .busy_f1             (f2_busy_reg),
      .younger_same_set    (f1_valid_reg && !f1_scrub_reg && (f1_set == f2_access_set)),
      .recall_match        (f2_recall_match_reg),
      .recall_free         (recall_free),
      .f4_victim_valid     (f4_victim_valid_reg),
      .f4_victim_idx       (f4_victim_idx_reg),
      .f4_victim_slice_addr(f4_victim_slice_addr_reg),
      .f5_victim_valid     (f5_victim_valid_reg),
      .f5_victim_idx       (f5_victim_idx_reg),
      .f5_victim_slice_addr(f5_victim_slice_addr_reg),
      .f3_valid            (f3_valid_reg),
      .f3_held             (f3_held_reg),
      .f3_alloc            (f3_alloc_reg),
      .f3_hit_way          (f3_hit_way_reg),
      .f3_set              (f3_set_reg),
      .f4_alloc            (f4_alloc_reg),
      .f4_way              (f4_way_reg),
      .f4_set              (f4_set_reg),
      .status              (f2_status),
      .recall_idx          (f2_recall_idx),
      .busy                (f2_busy),
      .alloc_need          (alloc_need),
      .line_match          (f2_line_match)
  );

  assign f2_ok    = f2_valid_reg && !f2_scrub_reg && (f2_status == `BZ_SFST_OK);

  // A hit needs no way, so its outcome is OK exactly when the row is clean and the line is not
  // under recall. The hold table takes this form to keep the transaction table off its path.
  assign f2_hit_ok = f2_valid_reg && !f2_scrub_reg && hit_any && !any_err && !f2_line_match;

  // An Evict or a WriteBack has done all it does to its entry at this lookup and sends only its
  // Comp (or takes its data) afterwards, so its hit holds no way, like an Evict that leaves the
  // entry Invalid. Decoded from the F2 registers only.
  wire hold_keep;

  assign hold_keep = keep && !((f2_op_reg == `BZ_SFOP_LOOKUP)
                               && ((f2_req_op_reg == `BZ_OP_EVICT) || (f2_req_op_reg == `BZ_OP_WRITEBACK)));

  assign f2_valid = f2_lookup_reg;
  assign f2_hid   = f2_hid_reg;
  assign f2_set   = f2_access_set;
  assign f2_alloc = f2_ok && keep;

  // F2 decision registered toward the tracker
  reg                    result_valid_reg;
  reg [  `BZ_SFST_W-1:0] result_status_reg;
  reg [ RECALL_BITS-1:0] result_recall_idx_reg;
  reg [   `BZ_ACT_W-1:0] result_action_reg;
  reg [ `BZ_GRANT_W-1:0] result_grant_reg;
  reg [     STATE_W-1:0] result_state_reg;
  reg [   SHARERS_W-1:0] result_sharers_reg;
  reg [`BZ_SNPCNT_W-1:0] result_snp_count_reg;
  reg                    result_alloc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_valid_reg <= 1'b0;
    end else begin
      result_valid_reg <= f2_valid;
    end
  end

  always @(posedge clk) begin
    if (f2_valid) begin
      result_status_reg     <= f2_status;
      result_recall_idx_reg <= f2_recall_idx;
      result_action_reg     <= f2_action;
      result_grant_reg      <= f2_grant;
      result_state_reg      <= out_state;
      result_sharers_reg    <= out_sharers;
      result_snp_count_reg  <= f2_snp_count;
      result_alloc_reg      <= f2_alloc;
    end
  end

  // one copy of the decision per tracker group
  genvar g;
  generate
    for (g = 0; g < `BZ_TRK_GROUPS; g = g + 1) begin : g_res_copy
      bz_copy_reg #(
          .WIDTH(`BZ_SFST_W + RECALL_BITS + `BZ_ACT_W + `BZ_GRANT_W + `BZ_SNPCNT_W + 1)
      ) u_copy (
          .clk(clk),
          .en(f2_valid),
          .d({f2_status, f2_recall_idx, f2_action, f2_grant, f2_snp_count, f2_alloc}),
          .q({
            f3_status_group[g*`BZ_SFST_W+:`BZ_SFST_W],
            f3_recall_idx_group[g*RECALL_BITS+:RECALL_BITS],
            f3_action_group[g*`BZ_ACT_W+:`BZ_ACT_W],
            f3_grant_group[g*`BZ_GRANT_W+:`BZ_GRANT_W],
            f3_snp_count_group[g*`BZ_SNPCNT_W+:`BZ_SNPCNT_W],
            f3_alloc_group[g]
          })
      );
    end
  endgenerate

  assign f3_valid          = result_valid_reg;
  assign f3_status         = result_status_reg;
  assign f3_recall_idx     = result_recall_idx_reg;
  assign f3_action         = result_action_reg;
  assign f3_grant          = result_grant_reg;
  assign f3_state          = result_state_reg;
  assign f3_owner          = result_sharers_reg[`BZ_SHARERS_PTR0];
  assign f3_pointer1       = result_sharers_reg[`BZ_SHARERS_PTR1];
  assign f3_pointer1_valid = result_sharers_reg[`BZ_SHARERS_PTR1_V];
  assign f3_vector         = result_sharers_reg[`BZ_SHARERS_VEC];
  assign f3_snp_count      = result_snp_count_reg;
  assign f3_alloc          = result_alloc_reg;

  // F2: ways freed since the F1 query. The F1 query and the holds added at F2 still count a way
  // whose tracker releases in the F1 or F2 cycle, whose holder drops its hold with a hit that
  // leaves the entry Invalid, or that an allocation took in the cycle of its tracker's release,
  // though the hold table does not have it at F3. These ways are taken out of the F3 busy vector
  // here, from registers, so that F3 excludes exactly the ways held in its own cycle.
  wire                release_held;
  wire [SET_BITS-1:0] release_set;
  wire [   WAY_W-1:0] release_way;
  reg                 release_last_reg;
  reg  [SET_BITS-1:0] release_last_set_reg;
  reg  [   WAY_W-1:0] release_last_way_reg;
  wire [    WAYS-1:0] f2_freed;

  always @(posedge clk) begin
    if (!rst_n) begin
      release_last_reg <= 1'b0;
    end else begin
      release_last_reg <= release_held;
    end
  end

  always @(posedge clk) begin
    release_last_set_reg <= release_set;
    release_last_way_reg <= release_way;
  end

  assign f2_freed = ((release_held && (release_set == f2_access_set))
                     ? ({{(WAYS - 1) {1'b0}}, 1'b1} << release_way) : {WAYS{1'b0}})
                  | ((release_last_reg && (release_last_set_reg == f2_access_set))
                     ? ({{(WAYS - 1) {1'b0}}, 1'b1} << release_last_way_reg) : {WAYS{1'b0}})
                  | ((f3_valid_reg && f3_unheld_reg && (f3_set_reg == f2_access_set))
                     ? ({{(WAYS - 1) {1'b0}}, 1'b1} << f3_hit_way_reg) : {WAYS{1'b0}})
                  | ((f4_alloc_reg && !f4_held_reg && (f4_set_reg == f2_access_set))
                     ? ({{(WAYS - 1) {1'b0}}, 1'b1} << f4_way_reg) : {WAYS{1'b0}});

  // F3 registers
  reg                 f3_write_reg;
  reg                 f3_hit_reg;
  reg                 f3_touch_reg;
  reg [     WAYS-1:0] f3_busy_reg;
  reg [    HID_W-1:0] f3_hid_reg;
  reg [    TAG_W-1:0] f3_tag_reg;
  reg [    ECC_W-1:0] f3_tag_check_reg;
  reg [  STATE_W-1:0] f3_new_state_reg;
  reg [SHARERS_W-1:0] f3_new_sharers_reg;
  reg [    ROW_W-1:0] f3_row_reg;
  reg [     WAYS-1:0] f3_keep_fixed_reg;
  reg                 f3_scrub_reg;
  reg                 f3_walk_reg;
  reg                 coarse_reg;
  reg                 hit_evt_reg;
  reg                 miss_evt_reg;
  reg                 wait_way_evt_reg;
  reg                 wait_recall_evt_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f3_valid_reg        <= 1'b0;
      f3_scrub_reg        <= 1'b0;
      f3_walk_reg         <= 1'b0;
      coarse_reg          <= 1'b0;
      hit_evt_reg         <= 1'b0;
      miss_evt_reg        <= 1'b0;
      wait_way_evt_reg    <= 1'b0;
      wait_recall_evt_reg <= 1'b0;
      f3_fix_reg          <= 1'b0;
      f3_write_reg        <= 1'b0;
      f3_alloc_reg        <= 1'b0;
      f3_held_reg         <= 1'b0;
      f3_touch_reg        <= 1'b0;
      f3_unheld_reg       <= 1'b0;
    end else begin
      f3_valid_reg <= f2_valid_reg;
      f3_scrub_reg <= f2_valid_reg && f2_scrub_reg;
      f3_walk_reg <= f2_valid_reg && f2_walk_reg;
      coarse_reg <= f2_ok && (old_state == `BZ_ST_PTR) && (new_state == `BZ_ST_COARSE);
      hit_evt_reg <= f2_ok && (out_state != `BZ_ST_INV);
      miss_evt_reg <= f2_ok && (out_state == `BZ_ST_INV);
      wait_way_evt_reg <= f2_valid && (f2_status == `BZ_SFST_WAIT_WAY);
      wait_recall_evt_reg <= f2_valid && ((f2_status == `BZ_SFST_WAIT_RECALL_ANY)
                                       || (f2_status == `BZ_SFST_WAIT_RECALL_LINE));
      f3_fix_reg <= f2_valid_reg && any_err;
      f3_write_reg <= f2_ok && write;
      f3_alloc_reg <= f2_ok && alloc_need;
      f3_held_reg <= f2_hit_ok && hold_keep;
      f3_touch_reg <= f2_ok && touch;
      f3_unheld_reg <= f2_hit_ok && !hold_keep;
    end
  end

  // F2: erroneous ways that the write in F4 has not rewritten since this access read its row
  wire            f2_f4_write;
  wire [WAYS-1:0] f4_entry_way;
  wire [WAYS-1:0] f2_keep_fixed;

  assign f2_f4_write   = f4_wr_reg && (f4_set_reg == f2_access_set);
  assign f4_entry_way  = {{(WAYS - 1) {1'b0}}, f4_entry_reg} << f4_way_reg;
  assign f2_keep_fixed = f2_err_way & ~(f2_f4_write ? f4_entry_way : {WAYS{1'b0}});

  // the newest row of the set goes on with the access, with its errors corrected
  always @(posedge clk) begin
    if (f2_valid_reg) begin
      f3_hid_reg         <= f2_hid_reg;
      f3_set_reg         <= f2_access_set;
      f3_tag_reg         <= f2_slice_addr_reg[SLICE_ADDR_W-1:SET_BITS];
      f3_tag_check_reg   <= f2_tag_check_reg;
      f3_hit_reg         <= hit_any;
      f3_hit_way_reg     <= hit_way;
      f3_new_state_reg   <= new_state;
      f3_new_sharers_reg <= new_sharers;
      f3_busy_reg        <= f2_busy & ~f2_freed;
      f3_keep_fixed_reg  <= f2_keep_fixed;
    end
  end

  wire [ROW_W-1:0] f3_row_next;

  genvar e;
  generate
    for (e = 0; e < WAYS; e = e + 1) begin : g_f3_row
      assign f3_row_next[e*ENTRY_W+:ENTRY_W] = f2_keep_fixed[e] ? fixed_row[e*ENTRY_W+:ENTRY_W]
                                             : f2_f4_write ? f4_row_reg[e*ENTRY_W+:ENTRY_W]
                                             : f2_row_reg[e*ENTRY_W+:ENTRY_W];
    end
  endgenerate

  assign f3_row_next[ROW_W-1:WAYS*ENTRY_W] = f2_f4_write ? f4_row_reg[ROW_W-1:WAYS*ENTRY_W]
                                                         : f2_row_reg[ROW_W-1:WAYS*ENTRY_W];

  always @(posedge clk) begin
    if (f2_valid_reg) begin
      f3_row_reg <= f3_row_next;
    end
  end

  // The same-set compares of F3 with F2 and F4 are made a cycle ahead from the next set of each
  // stage, because a compare at F3 sat in front of the victim choice.
  wire [SET_BITS-1:0] f2_set_next;
  wire [SET_BITS-1:0] f3_set_next;
  wire [SET_BITS-1:0] f4_set_next;
  reg                 f2_f3_same_set_reg;
  reg                 f3_f4_same_set_reg;

  assign f2_set_next = f1_valid_reg ? f1_set : f2_access_set;
  assign f3_set_next = f2_valid_reg ? f2_access_set : f3_set_reg;
  assign f4_set_next = f3_valid_reg ? f3_set_reg : f4_set_reg;

  always @(posedge clk) begin
    f2_f3_same_set_reg <= (f2_set_next == f3_set_next);
    f3_f4_same_set_reg <= (f3_set_next == f4_set_next);
  end

  wire row_bypass_next;
  wire [WAYS:0] f3_row_bypass_copy;

  assign row_bypass_next = f3_valid_reg && (f3_fix_reg || f3_write_reg) && (f3_set_next == f4_set_next);

  // The bypass select drives every bit of the row ahead of the victim choice, so each entry and
  // the pseudo-LRU field take their own copy of it, reset through its input, to keep its fanout
  // off the critical path.
  genvar b;
  generate
    for (b = 0; b <= WAYS; b = b + 1) begin : g_bypass_copy
      bz_copy_reg #(
          .WIDTH(1)
      ) u_copy (
          .clk(clk),
          .en (1'b1),
          .d  (rst_n && row_bypass_next),
          .q  (f3_row_bypass_copy[b])
      );
    end
  endgenerate

  assign f3_hid = f3_hid_reg;
  assign f3_set = f3_set_reg;
  assign f3_way = f3_hit_way_reg;

  // hold table
  wire [             WAY_W-1:0] f3_chosen_way;
  wire                          f3_way_found;
  wire [         `BZ_TRK_N-1:0] held_valid;
  wire [`BZ_TRK_N*SET_BITS-1:0] held_set;
  wire [   `BZ_TRK_N*WAY_W-1:0] held_way;

  bz_sf_hold u_hold (
      .clk          (clk),
      .rst_n        (rst_n),
      .hit_valid    (f2_hit_ok),
      .hit_keep     (hold_keep),
      .hit_hid      (f2_hid_reg),
      .hit_set      (f2_access_set),
      .hit_way      (hit_way),
      .alloc_valid  (f3_valid_reg && f3_alloc_reg && f3_way_found),
      .alloc_hid    (f3_hid_reg),
      .alloc_set    (f3_set_reg),
      .alloc_way    (f3_chosen_way),
      .release_valid(release_valid),
      .release_hid  (release_hid),
      .query_set    (f1_set),
      .query_busy   (f1_busy),
      .release_held (release_held),
      .release_set  (release_set),
      .release_way  (release_way),
      .held_valid   (held_valid),
      .held_set     (held_set),
      .held_way     (held_way)
  );

  // F3: victim, new entry, pseudo-LRU update, encode
  wire [    ROW_W-1:0] f3_row;
  wire [     WAYS-1:0] younger_hit;
  wire [     WAYS-1:0] f3_busy;
  wire [     WAYS-1:0] f4_hold_bit;
  wire [    ROW_W-1:0] new_row;
  wire                 evict_valid;
  wire [    TAG_W-1:0] victim_tag;
  wire [  STATE_W-1:0] evict_state;
  wire [SHARERS_W-1:0] evict_sharers;
  wire                 inj_apply;
  reg                  inj_done_reg;
  reg                  scrub_pass_reg;

  generate
    for (b = 0; b < WAYS; b = b + 1) begin : g_row_bypass
      assign f3_row[b*ENTRY_W+:ENTRY_W] = f3_row_bypass_copy[b] ? f4_row_reg[b*ENTRY_W+:ENTRY_W]
                                                                 : f3_row_reg[b*ENTRY_W+:ENTRY_W];
    end
  endgenerate

  assign f3_row[ROW_W-1:WAYS*ENTRY_W] = f3_row_bypass_copy[WAYS] ? f4_row_reg[ROW_W-1:WAYS*ENTRY_W]
                                                                 : f3_row_reg[ROW_W-1:WAYS*ENTRY_W];
  assign younger_hit = (f2_valid_reg && f2_f3_same_set_reg) ? f2_hit_reg : {WAYS{1'b0}};
  assign f4_hold_bit = {{(WAYS - 1) {1'b0}}, f4_held_reg} << f4_way_reg;
  assign f3_busy     = f3_busy_reg | (f3_f4_same_set_reg ? f4_hold_bit : {WAYS{1'b0}});
  assign inj_apply   = inj_valid && !inj_done_reg && f3_valid_reg && f3_touch_reg;

  // a correcting access keeps its corrected entries unless the write in F4 rewrote them
  wire [WAYS-1:0] f3_rewritten;
  wire [WAYS-1:0] f3_keep_fixed;

  assign f3_rewritten  = f3_f4_same_set_reg ? f4_entry_way : {WAYS{1'b0}};
  assign f3_keep_fixed = f3_fix_reg ? (f3_keep_fixed_reg & ~f3_rewritten) : {WAYS{1'b0}};

  bz_sf_update u_update (
      .row_in       (f3_row),
      .row_fixed    (f3_row_reg[WAYS*ENTRY_W-1:0]),
      .keep_fixed   (f3_keep_fixed),
      .fix          (f3_fix_reg),
      .hit          (f3_hit_reg),
      .hit_way      (f3_hit_way_reg),
      .alloc        (f3_alloc_reg),
      .touch        (f3_touch_reg),
      .tag          (f3_tag_reg),
      .tag_check    (f3_tag_check_reg),
      .new_state    (f3_new_state_reg),
      .new_sharers  (f3_new_sharers_reg),
      .inj_mask     (inj_apply ? inj_mask : {ECC_W{1'b0}}),
      .busy         (f3_busy | younger_hit),
      .row_out      (new_row),
      .way          (f3_chosen_way),
      .way_found    (f3_way_found),
      .evict_valid  (evict_valid),
      .victim_tag   (victim_tag),
      .evict_state  (evict_state),
      .evict_sharers(evict_sharers)
  );

  // the arm is still high in the cycle of inj_done, so the pulse itself blocks a second injection
  always @(posedge clk) begin
    if (!rst_n) begin
      inj_done_reg   <= 1'b0;
      scrub_pass_reg <= 1'b0;
    end else begin
      inj_done_reg   <= inj_apply;
      scrub_pass_reg <= f3_valid_reg && f3_scrub_reg && !f3_walk_reg && (f3_set_reg == SET_LAST);
    end
  end

  assign inj_done = inj_done_reg;
  assign scrub_pass = scrub_pass_reg;
  assign coarse_evt = coarse_reg;

  // filter events leave registers, a cycle after F2
  assign hit_evt = hit_evt_reg;
  assign miss_evt = miss_evt_reg;
  assign wait_way_evt = wait_way_evt_reg;
  assign wait_recall_evt = wait_recall_evt_reg;

  // F3: free recall entry for a valid victim
  wire    [   RECALL_N-1:0] recall_open;
  reg     [RECALL_BITS-1:0] recall_pick;
  integer                   pick_index;

  assign recall_open = recall_free & ~({{(RECALL_N - 1) {1'b0}}, f4_victim_valid_reg} << f4_victim_idx_reg);

  always @* begin
    recall_pick = {RECALL_BITS{1'b0}};
    for (pick_index = RECALL_N - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (recall_open[pick_index]) begin
        recall_pick = pick_index[RECALL_BITS-1:0];
      end
    end
  end

  // F4 registers
  reg [  STATE_W-1:0] f4_victim_state_reg;
  reg [SHARERS_W-1:0] f4_victim_sharers_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f4_wr_reg           <= 1'b0;
      f4_fix_reg          <= 1'b0;
      f4_entry_reg        <= 1'b0;
      f4_victim_valid_reg <= 1'b0;
      f4_alloc_reg        <= 1'b0;
      f4_held_reg         <= 1'b0;
      f5_victim_valid_reg <= 1'b0;
    end else begin
      f4_wr_reg           <= f3_valid_reg && (f3_fix_reg || f3_write_reg);
      f4_fix_reg          <= f3_valid_reg && f3_fix_reg;
      f4_entry_reg        <= f3_valid_reg && f3_write_reg && (f3_hit_reg || f3_alloc_reg);
      f4_victim_valid_reg <= f3_valid_reg && f3_alloc_reg && evict_valid;
      f4_alloc_reg        <= f3_valid_reg && f3_alloc_reg;
      // an allocation whose tracker releases in the same cycle holds nothing
      f4_held_reg         <= f3_valid_reg && f3_alloc_reg && !(release_valid && (release_hid == f3_hid_reg));
      f5_victim_valid_reg <= f4_victim_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (f3_valid_reg) begin
      f4_set_reg               <= f3_set_reg;
      f4_row_reg               <= new_row;
      f4_way_reg               <= f3_chosen_way;
      f4_victim_idx_reg        <= recall_pick;
      f4_victim_slice_addr_reg <= {victim_tag, f3_set_reg};
      f4_victim_state_reg      <= evict_state;
      f4_victim_sharers_reg    <= evict_sharers;
    end
  end

  always @(posedge clk) begin
    if (f4_victim_valid_reg) begin
      f5_victim_idx_reg <= f4_victim_idx_reg;
      f5_victim_slice_addr_reg <= f4_victim_slice_addr_reg;
    end
  end

  // F4: write and victim hand-off
  assign victim_valid = f4_victim_valid_reg;
  assign victim_idx = f4_victim_idx_reg;
  assign victim_slice_addr = f4_victim_slice_addr_reg;
  assign victim_state = f4_victim_state_reg;
  assign victim_sharers = f4_victim_sharers_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // hold table contents are read by the bound checker only, the top sharer bit is always zero
  wire unused_held = |{held_valid, held_set, held_way, result_sharers_reg[SHARERS_W-1]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
