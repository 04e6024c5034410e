`include "bz_defs.vh"

module bz_sf_decide (
    input  wire [   `BZ_SFOP_W-1:0] op,
    input  wire [     `BZ_OP_W-1:0] req_op,
    input  wire [   `BZ_KIND_W-1:0] kind,
    input  wire [  `BZ_AGENT_W-1:0] agent,
    input  wire                     drained,
    input  wire [   `BZ_GROUPS-1:0] mask,
    input  wire                     hit,
    input  wire [     `BZ_ST_W-1:0] state,
    input  wire [`BZ_SHARERS_W-1:0] sharers,
    input  wire                     pointers_same,
    output reg  [    `BZ_ACT_W-1:0] action,
    output reg  [  `BZ_GRANT_W-1:0] grant,
    output reg  [ `BZ_SNPCNT_W-1:0] snp_count,
    output reg  [     `BZ_ST_W-1:0] new_state,
    output reg  [`BZ_SHARERS_W-1:0] new_sharers,
    output reg  [     `BZ_ST_W-1:0] out_state,
    output reg  [`BZ_SHARERS_W-1:0] out_sharers,
    output wire                     keep,
    output wire                     touch,
    output wire                     write
);

  localparam AGENT_W = `BZ_AGENT_W;
  localparam GROUP_W = `BZ_GROUP_W;
  localparam GROUPS = `BZ_GROUPS;
  localparam SHARERS_W = `BZ_SHARERS_W;
  localparam COUNT_W = `BZ_SNPCNT_W;
  localparam GROUP_SHIFT = AGENT_W - GROUP_W;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  localparam STATE_W = `BZ_ST_W;

  // old entry fields
  wire               is_unique;
  wire               is_shared_ptr;
  wire               is_coarse;
  wire               is_shared;
  wire [AGENT_W-1:0] owner;
  wire [AGENT_W-1:0] pointer1;
  wire               pointer1_valid;
  wire [ GROUPS-1:0] vector;
  wire [GROUP_W-1:0] requester_group;
  wire [ GROUPS-1:0] requester_group_bit;
  wire               owner_is_requester;
  wire               pointer0_is_requester;
  wire               pointer1_is_requester;
  wire               pointer_names_requester;
  wire               exclude_requester;

  assign is_unique               = hit && (state == `BZ_ST_UNIQUE);
  assign is_shared_ptr           = hit && (state == `BZ_ST_PTR);
  assign is_coarse               = hit && (state == `BZ_ST_COARSE);
  assign is_shared               = is_shared_ptr || is_coarse;
  assign owner                   = sharers[`BZ_SHARERS_PTR0];
  assign pointer1                = sharers[`BZ_SHARERS_PTR1];
  assign pointer1_valid          = sharers[`BZ_SHARERS_PTR1_V];
  assign vector                  = sharers[`BZ_SHARERS_VEC];
  assign requester_group         = agent[AGENT_W-1:GROUP_SHIFT];
  assign requester_group_bit     = {{(GROUPS - 1) {1'b0}}, 1'b1} << requester_group;
  assign owner_is_requester      = (owner == agent);
  assign pointer0_is_requester   = owner_is_requester;
  assign pointer1_is_requester   = pointer1_valid && (pointer1 == agent);
  assign pointer_names_requester = pointer0_is_requester || pointer1_is_requester;
  assign exclude_requester       = (kind == `BZ_KIND_AGENT);

  // snoop counts
  reg [COUNT_W-1:0] vector_count;
  reg [COUNT_W-1:0] count_all;
  reg [COUNT_W-1:0] count_others;
  integer g;

  always @* begin
    vector_count = {COUNT_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      vector_count = vector_count + {{(COUNT_W - 1) {1'b0}}, vector[g]};
    end
  end

  // The snoop generator sends one snoop per target agent, so a second pointer equal to the first,
  // which only a miscorrected entry holds, is not counted again.
  wire pointer1_counted = pointer1_valid && !pointers_same;

  always @* begin
    count_all    = {COUNT_W{1'b0}};
    count_others = {COUNT_W{1'b0}};
    if (is_unique) begin
      count_all    = COUNT_ONE;
      count_others = (exclude_requester && owner_is_requester) ? {COUNT_W{1'b0}} : COUNT_ONE;
    end else if (is_shared_ptr) begin
      count_all = pointer1_counted ? (COUNT_ONE + COUNT_ONE) : COUNT_ONE;
      count_others = {{(COUNT_W - 1) {1'b0}}, !(exclude_requester && pointer0_is_requester)}
                   + {{(COUNT_W - 1) {1'b0}}, pointer1_counted && !(exclude_requester && pointer1_is_requester)};
    end else if (is_coarse) begin
      count_all = vector_count << 2;
      count_others = count_all - ((exclude_requester && |(vector & requester_group_bit)) ? COUNT_ONE : {COUNT_W{1'b0}});
    end
  end

  // sharer field with R added
  reg [  STATE_W-1:0] add_state;
  reg [SHARERS_W-1:0] add_sharers;

  always @* begin
    add_state   = state;
    add_sharers = sharers;
    if (is_unique) begin
      if (!owner_is_requester) begin
        add_state   = `BZ_ST_PTR;
        add_sharers = {{(SHARERS_W - 2 * AGENT_W - 1) {1'b0}}, 1'b1, agent, owner};
      end
    end else if (is_shared_ptr) begin
      if (!pointer_names_requester) begin
        if (!pointer1_valid) begin
          add_sharers = {{(SHARERS_W - 2 * AGENT_W - 1) {1'b0}}, 1'b1, agent, owner};
        end else begin
          add_state = `BZ_ST_COARSE;
          add_sharers = {
            1'b0,
            requester_group_bit | ({{(GROUPS - 1) {1'b0}}, 1'b1} << owner[AGENT_W-1:GROUP_SHIFT])
                           | ({{(GROUPS - 1) {1'b0}}, 1'b1} << pointer1[AGENT_W-1:GROUP_SHIFT])
          };
        end
      end
    end else if (is_coarse) begin
      add_sharers = {1'b0, vector | requester_group_bit};
    end
  end

  // sharer field with R removed where precise
  reg [  STATE_W-1:0] remove_state;
  reg [SHARERS_W-1:0] remove_sharers;

  always @* begin
    remove_state   = hit ? state : `BZ_ST_INV;
    remove_sharers = hit ? sharers : {SHARERS_W{1'b0}};
    if (is_unique && owner_is_requester) begin
      remove_state   = `BZ_ST_INV;
      remove_sharers = {SHARERS_W{1'b0}};
    end else if (is_shared_ptr && pointer0_is_requester) begin
      if (pointer1_valid) begin
        remove_sharers = {{(SHARERS_W - AGENT_W) {1'b0}}, pointer1};
      end else begin
        remove_state   = `BZ_ST_INV;
        remove_sharers = {SHARERS_W{1'b0}};
      end
    end else if (is_shared_ptr && pointer1_is_requester) begin
      remove_sharers = {{(SHARERS_W - AGENT_W) {1'b0}}, owner};
    end
  end

  // masked holders and the entry without them
  wire [   GROUPS-1:0] owner_bit;
  wire [   GROUPS-1:0] pointer1_bit;
  wire                 owner_masked;
  wire                 pointer1_masked;
  wire [   GROUPS-1:0] vector_masked;
  wire [   GROUPS-1:0] vector_left;
  reg                  drain_hit;
  reg  [  STATE_W-1:0] drain_state;
  reg  [SHARERS_W-1:0] drain_sharers;
  reg  [  STATE_W-1:0] left_state;
  reg  [SHARERS_W-1:0] left_sharers;

  assign owner_bit       = {{(GROUPS - 1) {1'b0}}, 1'b1} << owner[AGENT_W-1:GROUP_SHIFT];
  assign pointer1_bit    = {{(GROUPS - 1) {1'b0}}, 1'b1} << pointer1[AGENT_W-1:GROUP_SHIFT];
  assign owner_masked    = |(owner_bit & mask);
  assign pointer1_masked = pointer1_valid && (|(pointer1_bit & mask));
  assign vector_masked   = vector & mask;
  assign vector_left     = vector & ~mask;

  always @* begin
    drain_hit   = 1'b0;
    drain_state = state;
    drain_sharers   = {SHARERS_W{1'b0}};
    left_state  = `BZ_ST_INV;
    left_sharers    = {SHARERS_W{1'b0}};
    if (is_unique) begin
      drain_hit = owner_masked;
      drain_sharers = {{(SHARERS_W - AGENT_W) {1'b0}}, owner};
      if (!owner_masked) begin
        left_state   = state;
        left_sharers = sharers;
      end
    end else if (is_shared_ptr) begin
      drain_hit = owner_masked || pointer1_masked;
      if (owner_masked && pointer1_masked) begin
        drain_sharers = {{(SHARERS_W - 2 * AGENT_W - 1) {1'b0}}, 1'b1, pointer1, owner};
      end else if (owner_masked) begin
        drain_sharers = {{(SHARERS_W - AGENT_W) {1'b0}}, owner};
        if (pointer1_valid) begin
          left_state   = `BZ_ST_PTR;
          left_sharers = {{(SHARERS_W - AGENT_W) {1'b0}}, pointer1};
        end
      end else begin
        drain_sharers = {{(SHARERS_W - AGENT_W) {1'b0}}, pointer1};
        left_state = `BZ_ST_PTR;
        left_sharers = {{(SHARERS_W - AGENT_W) {1'b0}}, owner};
      end
    end else if (is_coarse) begin
      drain_hit = |vector_masked;
      drain_sharers = {1'b0, vector_masked};
      if (|vector_left) begin
        left_state   = `BZ_ST_COARSE;
        left_sharers = {1'b0, vector_left};
      end
    end
  end

  // masked holder count
  reg [COUNT_W-1:0] masked_groups;

  always @* begin
    masked_groups = {COUNT_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      masked_groups = masked_groups + {{(COUNT_W - 1) {1'b0}}, vector_masked[g]};
    end
  end

  // transaction table
  wire [SHARERS_W-1:0] unique_requester_sharers;
  wire [  STATE_W-1:0] old_state;
  wire [SHARERS_W-1:0] old_sharers;

  assign unique_requester_sharers = {{(SHARERS_W - AGENT_W) {1'b0}}, agent};
  assign old_state                = hit ? state : `BZ_ST_INV;
  assign old_sharers              = hit ? sharers : {SHARERS_W{1'b0}};

  always @* begin
    action      = `BZ_ACT_ERR;
    grant       = `BZ_GRANT_COPY;
    snp_count   = {COUNT_W{1'b0}};
    new_state   = old_state;
    new_sharers = old_sharers;
    out_state   = old_state;
    out_sharers = old_sharers;
    if (op == `BZ_SFOP_REMOVE) begin
      action      = `BZ_ACT_NONE;
      new_state   = remove_state;
      new_sharers = remove_sharers;
    end else if (drained) begin
      action = `BZ_ACT_ERR;
    end else begin
      case (req_op)
        `BZ_OP_RD_SHARED: begin
          if (is_unique && !owner_is_requester) begin
            action      = `BZ_ACT_FWD;
            grant       = `BZ_GRANT_S;
            snp_count   = COUNT_ONE;
            new_state   = add_state;
            new_sharers = add_sharers;
          end else if (is_shared) begin
            action      = `BZ_ACT_RD;
            grant       = `BZ_GRANT_S;
            new_state   = add_state;
            new_sharers = add_sharers;
          end else begin
            action      = `BZ_ACT_RD;
            grant       = `BZ_GRANT_E;
            new_state   = `BZ_ST_UNIQUE;
            new_sharers = unique_requester_sharers;
          end
        end
        `BZ_OP_RD_UNIQUE, `BZ_OP_UPGRADE: begin
          grant       = `BZ_GRANT_E;
          new_state   = `BZ_ST_UNIQUE;
          new_sharers = unique_requester_sharers;
          if (is_unique && !owner_is_requester) begin
            action    = `BZ_ACT_FWD;
            snp_count = COUNT_ONE;
          end else if ((req_op == `BZ_OP_UPGRADE) && is_shared_ptr && pointer_names_requester) begin
            action    = `BZ_ACT_INV_COMP;
            snp_count = count_others;
          end else if (is_shared) begin
            action    = `BZ_ACT_INV_RD;
            snp_count = count_others;
          end else begin
            action = `BZ_ACT_RD;
          end
        end
        `BZ_OP_RD_ONCE: begin
          if (is_unique && !owner_is_requester) begin
            action    = `BZ_ACT_FWD;
            snp_count = COUNT_ONE;
          end else begin
            action = `BZ_ACT_RD;
          end
        end
        `BZ_OP_WRITEBACK: begin
          if (is_unique && owner_is_requester) begin
            action      = `BZ_ACT_SEND_DATA;
            new_state   = `BZ_ST_INV;
            new_sharers = {SHARERS_W{1'b0}};
          end else begin
            action      = `BZ_ACT_COMP;
            new_state   = remove_state;
            new_sharers = remove_sharers;
          end
        end
        `BZ_OP_EVICT: begin
          action      = `BZ_ACT_COMP;
          new_state   = remove_state;
          new_sharers = remove_sharers;
        end
        // a sync request and a sync cancel recall every copy like an atomic
        `BZ_OP_ATOMIC, `BZ_OP_SYNC, `BZ_OP_SYNC_CANCEL: begin
          action      = `BZ_ACT_RECALL_RD;
          snp_count   = count_all;
          new_state   = `BZ_ST_INV;
          new_sharers = {SHARERS_W{1'b0}};
        end
        `BZ_OP_IO_READ: begin
          if (is_unique) begin
            action    = `BZ_ACT_COPY;
            snp_count = COUNT_ONE;
          end else begin
            action = `BZ_ACT_RD;
          end
        end
        `BZ_OP_IO_WRITE, `BZ_OP_IO_WRITE_PART: begin
          action      = `BZ_ACT_INV_WR;
          snp_count   = count_all;
          new_state   = `BZ_ST_INV;
          new_sharers = {SHARERS_W{1'b0}};
        end
        `BZ_OP_DRAIN: begin
          action = `BZ_ACT_NONE;
          if (drain_hit) begin
            action      = `BZ_ACT_DRAIN;
            new_state   = left_state;
            new_sharers = left_sharers;
            out_state   = drain_state;
            out_sharers = drain_sharers;
            if (is_unique) begin
              snp_count = COUNT_ONE;
            end else if (is_shared_ptr) begin
              snp_count = (owner_masked && pointer1_masked && !pointers_same) ? (COUNT_ONE + COUNT_ONE) : COUNT_ONE;
            end else begin
              snp_count = masked_groups << 2;
            end
          end
        end
        default: begin
          action = `BZ_ACT_ERR;
        end
      endcase
    end
  end

  assign keep  = (new_state != `BZ_ST_INV) && (action != `BZ_ACT_ERR);
  assign touch = (op != `BZ_SFOP_REMOVE) && (action != `BZ_ACT_ERR) && (hit || keep);
  assign write = (action != `BZ_ACT_ERR) && (hit || keep);

endmodule
