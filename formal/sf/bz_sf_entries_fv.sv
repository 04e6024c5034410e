`include "bz_defs.vh"

module bz_sf_entries_fv (
    input wire                     clk,
    input wire                     access,
    input wire                     ok,
    input wire                     fix,
    input wire [   `BZ_SFOP_W-1:0] op,
    input wire [     `BZ_OP_W-1:0] req_op,
    input wire [   `BZ_KIND_W-1:0] kind,
    input wire [  `BZ_AGENT_W-1:0] agent,
    input wire                     drained,
    input wire [   `BZ_GROUPS-1:0] mask,
    input wire [    `BZ_TAG_W-1:0] tag,
    input wire [    `BZ_ECC_W-1:0] tag_check,
    input wire [    `BZ_ECC_W-1:0] inj_mask,
    input wire [  `BZ_SF_WAYS-1:0] busy,
    input wire [     `BZ_ST_W-1:0] free_state,
    input wire [`BZ_SHARERS_W-1:0] free_sharers,
    input wire [`BZ_SF_WAYS*`BZ_ENT_W-1:0] corrected_row,
    input wire [  `BZ_SF_WAYS-1:0] corrected_ways
);

  localparam WAYS = `BZ_SF_WAYS;
  localparam WAY_W = `BZ_WAY_W;
  localparam ENTRY_W = `BZ_ENT_W;
  localparam ROW_W = `BZ_ROW_W;
  localparam TAG_W = `BZ_TAG_W;
  localparam STATE_W = `BZ_ST_W;
  localparam SHARERS_W = `BZ_SHARERS_W;
  localparam AGENT_W = `BZ_AGENT_W;
  localparam STATE_LSB = SHARERS_W;
  localparam TAG_LSB = SHARERS_W + STATE_W;

  // sharer field as the filter states define it
  function entry_formed;
    input [STATE_W-1:0] state;
    input [SHARERS_W-1:0] sharers;
    begin
      case (state)
        `BZ_ST_INV: entry_formed = (sharers == {SHARERS_W{1'b0}});
        `BZ_ST_UNIQUE:
        entry_formed = (sharers[SHARERS_W-1:AGENT_W] == {(SHARERS_W - AGENT_W) {1'b0}});
        `BZ_ST_PTR:
        entry_formed = (sharers[SHARERS_W-1:`BZ_SHARERS_PTR1_V+1] == {(SHARERS_W - `BZ_SHARERS_PTR1_V - 1) {1'b0}}) &&
            (sharers[`BZ_SHARERS_PTR1_V] ? (sharers[`BZ_SHARERS_PTR1] != sharers[`BZ_SHARERS_PTR0]) :
                                   (sharers[`BZ_SHARERS_PTR1] == {AGENT_W{1'b0}}));
        default:
        entry_formed = !sharers[SHARERS_W-1] && (sharers[`BZ_SHARERS_VEC] != {`BZ_GROUPS{1'b0}});
      endcase
    end
  endfunction

  function entry_names;
    input [STATE_W-1:0] state;
    input [SHARERS_W-1:0] sharers;
    input [AGENT_W-1:0] who;
    begin
      case (state)
        `BZ_ST_INV: entry_names = 1'b0;
        `BZ_ST_UNIQUE: entry_names = (sharers[`BZ_SHARERS_PTR0] == who);
        `BZ_ST_PTR:
        entry_names = (sharers[`BZ_SHARERS_PTR0] == who) || (sharers[`BZ_SHARERS_PTR1_V] && (sharers[`BZ_SHARERS_PTR1] == who));
        default: entry_names = sharers[who[AGENT_W-1-:`BZ_GROUP_W]];
      endcase
    end
  endfunction

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // the row of one set, all Invalid with zero check bits after the init walk
  reg [ROW_W-1:0] row_reg;

  // accesses to a set are applied one at a time, so each compares with the row left by the last
  wire [WAYS-1:0] hit;
  wire [WAYS*`BZ_ECC_W-1:0] syndrome;
  wire [`BZ_RECALL_N-1:0] recall_match;

  bz_sf_compare u_compare (
      .entries       (row_reg[WAYS*ENTRY_W-1:0]),
      .tag           (tag),
      .slice_addr    ({`BZ_SLICE_ADDR_W{1'b0}}),
      .recall_valid     ({`BZ_RECALL_N{1'b0}}),
      .recall_slice_addr({(`BZ_RECALL_N * `BZ_SLICE_ADDR_W) {1'b0}}),
      .hit           (hit),
      .syndrome      (syndrome),
      .recall_match     (recall_match)
  );

  // hit way and entry as the pipeline selects them
  reg [WAY_W-1:0] hit_way;
  reg [STATE_W+SHARERS_W-1:0] hit_entry;
  integer h;
  always @* begin
    hit_way   = {WAY_W{1'b0}};
    hit_entry = {(STATE_W + SHARERS_W) {1'b0}};
    for (h = WAYS - 1; h >= 0; h = h - 1) begin
      if (hit[h]) hit_way = h;
    end
    for (h = 0; h < WAYS; h = h + 1) begin
      hit_entry = hit_entry | (row_reg[h*ENTRY_W+:STATE_W+SHARERS_W] & {(STATE_W + SHARERS_W) {hit[h]}});
    end
  end

  wire hit_any = |hit;

  wire [`BZ_ACT_W-1:0] action;
  wire [`BZ_GRANT_W-1:0] grant;
  wire [`BZ_SNPCNT_W-1:0] snp_count;
  wire [STATE_W-1:0] new_state;
  wire [SHARERS_W-1:0] new_sharers;
  wire [STATE_W-1:0] out_state;
  wire [SHARERS_W-1:0] out_sharers;
  wire keep;
  wire touch;
  wire write;

  bz_sf_decide u_decide (
      .op         (op),
      .req_op     (req_op),
      .kind       (kind),
      .agent      (agent),
      .drained    (drained),
      .mask       (mask),
      .hit        (hit_any),
      .state      (hit_any ? hit_entry[STATE_LSB+:STATE_W] : `BZ_ST_INV),
      .sharers    (hit_any ? hit_entry[SHARERS_W-1:0] : {SHARERS_W{1'b0}}),
      .pointers_same(hit_entry[`BZ_SHARERS_PTR1] == hit_entry[`BZ_SHARERS_PTR0]),
      .action        (action),
      .grant      (grant),
      .snp_count    (snp_count),
      .new_state  (new_state),
      .new_sharers(new_sharers),
      .out_state  (out_state),
      .out_sharers(out_sharers),
      .keep       (keep),
      .touch      (touch),
      .write      (write)
  );

  wire alloc = access && ok && !hit_any && keep;
  wire [ROW_W-1:0] row_out;
  wire [WAY_W-1:0] way;
  wire way_found;
  wire evict_valid;
  wire [TAG_W-1:0] victim_tag;
  wire [STATE_W-1:0] evict_state;
  wire [SHARERS_W-1:0] evict_sharers;

  bz_sf_update u_update (
      .row_in       (row_reg),
      .row_fixed    (row_reg[WAYS*ENTRY_W-1:0]),
      .keep_fixed   ({WAYS{1'b0}}),
      .fix          (access && fix),
      .hit          (hit_any),
      .hit_way      (hit_way),
      .alloc        (alloc),
      .touch        (access && ok && touch),
      .tag          (tag),
      .tag_check    (tag_check),
      .new_state    (new_state),
      .new_sharers  (new_sharers),
      .inj_mask     (inj_mask),
      .busy         (busy),
      .row_out      (row_out),
      .way          (way),
      .way_found    (way_found),
      .evict_valid  (evict_valid),
      .victim_tag   (victim_tag),
      .evict_state  (evict_state),
      .evict_sharers(evict_sharers)
  );

  // the row is written when the access corrects it, hits or allocates
  wire wr = access && (fix || (ok && write));

  always @(posedge clk) begin
    if (!rst_n) row_reg <= {ROW_W{1'b0}};
    else if (wr) row_reg <= row_out;
  end

  // an access with an ECC error is retried, and a miss goes ahead only with a way certain for it
  always @* begin
    if (rst_n) begin
      if (access && fix) assume (!ok);
      if (alloc) assume (way_found);
    end
  end

  // entries of the written row and of the stored row
  reg [STATE_W-1:0] out_entry_state[0:WAYS-1];
  reg [SHARERS_W-1:0] out_entry_sharers[0:WAYS-1];
  reg [TAG_W-1:0] out_tag[0:WAYS-1];
  reg [STATE_W-1:0] reg_entry_state[0:WAYS-1];
  reg [SHARERS_W-1:0] reg_entry_sharers[0:WAYS-1];
  reg [TAG_W-1:0] reg_tag[0:WAYS-1];
  reg out_alone;
  reg out_formed;
  reg out_duplicate;
  reg [WAY_W:0] out_count;
  reg out_at_way;
  reg out_names;
  reg reg_formed;
  reg reg_duplicate;
  integer a;
  integer b;
  always @* begin
    out_alone = 1'b1;
    out_formed = 1'b1;
    out_duplicate = 1'b0;
    out_count = {(WAY_W + 1) {1'b0}};
    out_at_way = 1'b0;
    out_names = 1'b0;
    reg_formed = 1'b1;
    reg_duplicate = 1'b0;
    for (a = 0; a < WAYS; a = a + 1) begin
      out_entry_state[a]  = row_out[a*ENTRY_W+STATE_LSB+:STATE_W];
      out_entry_sharers[a]  = row_out[a*ENTRY_W+:SHARERS_W];
      out_tag[a] = row_out[a*ENTRY_W+TAG_LSB+:TAG_W];
      reg_entry_state[a]  = row_reg[a*ENTRY_W+STATE_LSB+:STATE_W];
      reg_entry_sharers[a]  = row_reg[a*ENTRY_W+:SHARERS_W];
      reg_tag[a] = row_reg[a*ENTRY_W+TAG_LSB+:TAG_W];
    end
    for (a = 0; a < WAYS; a = a + 1) begin
      if (out_entry_state[a] == `BZ_ST_UNIQUE && out_entry_sharers[a][SHARERS_W-1:AGENT_W] != {(SHARERS_W - AGENT_W) {1'b0}})
        out_alone = 1'b0;
      if (!entry_formed(out_entry_state[a], out_entry_sharers[a])) out_formed = 1'b0;
      if (!entry_formed(reg_entry_state[a], reg_entry_sharers[a])) reg_formed = 1'b0;
      if (out_entry_state[a] != `BZ_ST_INV && out_tag[a] == tag) begin
        out_count = out_count + 1'b1;
        if (way == a) out_at_way = 1'b1;
        if (entry_names(out_entry_state[a], out_entry_sharers[a], agent)) out_names = 1'b1;
      end
      for (b = a + 1; b < WAYS; b = b + 1) begin
        if (out_entry_state[a] != `BZ_ST_INV && out_entry_state[b] != `BZ_ST_INV && out_tag[a] == out_tag[b])
          out_duplicate = 1'b1;
        if (reg_entry_state[a] != `BZ_ST_INV && reg_entry_state[b] != `BZ_ST_INV && reg_tag[a] == reg_tag[b])
          reg_duplicate = 1'b1;
      end
    end
  end

  // a read for a copy by an agent
  wire copy_read = access && ok && (op == `BZ_SFOP_LOOKUP) && !drained && (kind == `BZ_KIND_AGENT) &&
      ((req_op == `BZ_OP_RD_SHARED) || (req_op == `BZ_OP_RD_UNIQUE) || (req_op == `BZ_OP_UPGRADE));

  // properties of every row written
  always @* begin
    if (rst_n && wr) begin
      owner_alone : assert (out_alone);
      sharers_well_formed : assert (out_formed);
      no_duplicate_line : assert (!out_duplicate);
      alloc_one_entry : assert (!alloc || (out_count == 1 && out_at_way));
      requester_covered : assert (!copy_read || out_names);
    end
  end

  // A correction can give its entries any value. Written back over the stored row, the corrected
  // row still holds at most one valid entry of a tag.
  wire [ROW_W-1:0] fix_row_out;
  reg fix_duplicate;

  /* verilator lint_off PINCONNECTEMPTY */
  bz_sf_update u_update_fix (
      .row_in       (row_reg),
      .row_fixed    (corrected_row),
      .keep_fixed   (corrected_ways),
      .fix          (1'b1),
      .hit          (1'b0),
      .hit_way      ({WAY_W{1'b0}}),
      .alloc        (1'b0),
      .touch        (1'b0),
      .tag          (tag),
      .tag_check    (tag_check),
      .new_state    (new_state),
      .new_sharers  (new_sharers),
      .inj_mask     ({`BZ_ECC_W{1'b0}}),
      .busy         (busy),
      .row_out      (fix_row_out),
      .way          (),
      .way_found    (),
      .evict_valid  (),
      .victim_tag   (),
      .evict_state  (),
      .evict_sharers()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @* begin
    fix_duplicate = 1'b0;
    for (a = 0; a < WAYS; a = a + 1) begin
      for (b = a + 1; b < WAYS; b = b + 1) begin
        if (fix_row_out[a*ENTRY_W+STATE_LSB+:STATE_W] != `BZ_ST_INV && fix_row_out[b*ENTRY_W+STATE_LSB+:STATE_W] != `BZ_ST_INV &&
            fix_row_out[a*ENTRY_W+TAG_LSB+:TAG_W] == fix_row_out[b*ENTRY_W+TAG_LSB+:TAG_W])
          fix_duplicate = 1'b1;
      end
    end
  end

  always @* begin
    if (rst_n) begin
      fix_no_duplicate : assert (!fix_duplicate);
    end
  end

  // Any entry, a miscorrected one included, gets one ack counted for each snoop that the snoop
  // generator sends to the target set the tracker builds from the decided entry.
  wire [`BZ_ACT_W-1:0] any_action;
  wire [`BZ_SNPCNT_W-1:0] any_snp_count;
  wire [STATE_W-1:0] any_out_state;
  wire [SHARERS_W-1:0] any_out_sharers;

  /* verilator lint_off PINCONNECTEMPTY */
  bz_sf_decide u_decide_any (
      .op           (op),
      .req_op       (req_op),
      .kind         (kind),
      .agent        (agent),
      .drained      (drained),
      .mask         (mask),
      .hit          (1'b1),
      .state        (free_state),
      .sharers      (free_sharers),
      .pointers_same(free_sharers[`BZ_SHARERS_PTR1] == free_sharers[`BZ_SHARERS_PTR0]),
      .action       (any_action),
      .grant        (),
      .snp_count    (any_snp_count),
      .new_state    (),
      .new_sharers  (),
      .out_state    (any_out_state),
      .out_sharers  (any_out_sharers),
      .keep         (),
      .touch        (),
      .write        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  reg [`BZ_AGENTS-1:0] any_targets;
  reg [`BZ_SNPCNT_W-1:0] any_target_count;
  integer t;
  always @* begin
    any_targets = {`BZ_AGENTS{1'b0}};
    if (any_out_state == `BZ_ST_COARSE) begin
      for (t = 0; t < `BZ_AGENTS; t = t + 1) any_targets[t] = any_out_sharers[t/`BZ_GROUP_W];
    end else if (any_out_state != `BZ_ST_INV) begin
      any_targets[any_out_sharers[`BZ_SHARERS_PTR0]] = 1'b1;
      if (any_out_state == `BZ_ST_PTR && any_out_sharers[`BZ_SHARERS_PTR1_V])
        any_targets[any_out_sharers[`BZ_SHARERS_PTR1]] = 1'b1;
    end
    if (kind == `BZ_KIND_AGENT && any_action != `BZ_ACT_RECALL_RD) any_targets[agent] = 1'b0;
    any_target_count = {`BZ_SNPCNT_W{1'b0}};
    for (t = 0; t < `BZ_AGENTS; t = t + 1) any_target_count = any_target_count + any_targets[t];
  end

  wire any_snoop_action = (any_action == `BZ_ACT_INV_RD) || (any_action == `BZ_ACT_INV_COMP) ||
      (any_action == `BZ_ACT_INV_WR) || (any_action == `BZ_ACT_RECALL_RD) || (any_action == `BZ_ACT_DRAIN);

  // mesh requests come from agents, I/O requests from the I/O port, drain requests and sync cancels
  // from the drain engine
  wire legal_kind = (req_op <= `BZ_OP_MESH_MAX) ? (kind == `BZ_KIND_AGENT) :
      ((req_op == `BZ_OP_DRAIN) || (req_op == `BZ_OP_SYNC_CANCEL)) ? (kind == `BZ_KIND_DRAIN) :
      (kind == `BZ_KIND_IO);

  always @* begin
    if (any_snoop_action && legal_kind) begin
      snoop_count_targets : assert (any_snp_count == any_target_count);
    end
  end

  // inductive strengthening: the stored row obeys the same rules
  always @* begin
    if (rst_n) begin
      assert (reg_formed);
      assert (!reg_duplicate);
    end
  end

endmodule
