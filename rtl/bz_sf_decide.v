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
    output reg  [    `BZ_ACT_W-1:0] act,
    output reg  [  `BZ_GRANT_W-1:0] grant,
    output reg  [ `BZ_SNPCNT_W-1:0] snp_cnt,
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
  localparam CNT_W = `BZ_SNPCNT_W;
  localparam GROUP_SHIFT = AGENT_W - GROUP_W;
  localparam [CNT_W-1:0] CNT_ONE = 1;

  localparam ST_BITS = `BZ_ST_W;

  // old entry fields
  wire               is_unique;
  wire               is_ptr;
  wire               is_coarse;
  wire               is_shared;
  wire [AGENT_W-1:0] owner;
  wire [AGENT_W-1:0] ptr1;
  wire               ptr1_v;
  wire [ GROUPS-1:0] vec;
  wire [GROUP_W-1:0] group_r;
  wire [ GROUPS-1:0] group_r_bit;
  wire               owner_is_r;
  wire               ptr0_is_r;
  wire               ptr1_is_r;
  wire               ptr_names_r;
  wire               excl_r;

  assign is_unique   = hit && (state == `BZ_ST_UNIQUE);
  assign is_ptr      = hit && (state == `BZ_ST_PTR);
  assign is_coarse   = hit && (state == `BZ_ST_COARSE);
  assign is_shared   = is_ptr || is_coarse;
  assign owner       = sharers[`BZ_SHARERS_PTR0];
  assign ptr1        = sharers[`BZ_SHARERS_PTR1];
  assign ptr1_v      = sharers[`BZ_SHARERS_PTR1_V];
  assign vec         = sharers[`BZ_SHARERS_VEC];
  assign group_r     = agent[AGENT_W-1:GROUP_SHIFT];
  assign group_r_bit = {{(GROUPS - 1) {1'b0}}, 1'b1} << group_r;
  assign owner_is_r  = (owner == agent);
  assign ptr0_is_r   = owner_is_r;
  assign ptr1_is_r   = ptr1_v && (ptr1 == agent);
  assign ptr_names_r = ptr0_is_r || ptr1_is_r;
  assign excl_r      = (kind == `BZ_KIND_AGENT);

  // snoop counts
  reg [CNT_W-1:0] vec_count;
  reg [CNT_W-1:0] count_all;
  reg [CNT_W-1:0] count_others;
  integer g;

  always @* begin
    vec_count = {CNT_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      vec_count = vec_count + {{(CNT_W - 1) {1'b0}}, vec[g]};
    end
  end

  always @* begin
    count_all    = {CNT_W{1'b0}};
    count_others = {CNT_W{1'b0}};
    if (is_unique) begin
      count_all    = CNT_ONE;
      count_others = (excl_r && owner_is_r) ? {CNT_W{1'b0}} : CNT_ONE;
    end else if (is_ptr) begin
      count_all = ptr1_v ? (CNT_ONE + CNT_ONE) : CNT_ONE;
      count_others = count_all - ((excl_r && ptr0_is_r) ? CNT_ONE : {CNT_W{1'b0}})
                     - ((excl_r && ptr1_is_r) ? CNT_ONE : {CNT_W{1'b0}});
    end else if (is_coarse) begin
      count_all    = vec_count << 2;
      count_others = count_all - ((excl_r && |(vec & group_r_bit)) ? CNT_ONE : {CNT_W{1'b0}});
    end
  end

  // sharer field with R added
  reg [  ST_BITS-1:0] add_state;
  reg [SHARERS_W-1:0] add_sharers;

  always @* begin
    add_state   = state;
    add_sharers = sharers;
    if (is_unique) begin
      if (!owner_is_r) begin
        add_state   = `BZ_ST_PTR;
        add_sharers = {{(SHARERS_W - 2 * AGENT_W - 1) {1'b0}}, 1'b1, agent, owner};
      end
    end else if (is_ptr) begin
      if (!ptr_names_r) begin
        if (!ptr1_v) begin
          add_sharers = {{(SHARERS_W - 2 * AGENT_W - 1) {1'b0}}, 1'b1, agent, owner};
        end else begin
          add_state = `BZ_ST_COARSE;
          add_sharers = {
            1'b0,
            group_r_bit | ({{(GROUPS - 1) {1'b0}}, 1'b1} << owner[AGENT_W-1:GROUP_SHIFT])
                           | ({{(GROUPS - 1) {1'b0}}, 1'b1} << ptr1[AGENT_W-1:GROUP_SHIFT])
          };
        end
      end
    end else if (is_coarse) begin
      add_sharers = {1'b0, vec | group_r_bit};
    end
  end

  // sharer field with R removed where precise
  reg [  ST_BITS-1:0] rem_state;
  reg [SHARERS_W-1:0] rem_sharers;

  always @* begin
    rem_state   = hit ? state : `BZ_ST_INV;
    rem_sharers = hit ? sharers : {SHARERS_W{1'b0}};
    if (is_unique && owner_is_r) begin
      rem_state   = `BZ_ST_INV;
      rem_sharers = {SHARERS_W{1'b0}};
    end else if (is_ptr && ptr0_is_r) begin
      if (ptr1_v) begin
        rem_sharers = {{(SHARERS_W - AGENT_W) {1'b0}}, ptr1};
      end else begin
        rem_state   = `BZ_ST_INV;
        rem_sharers = {SHARERS_W{1'b0}};
      end
    end else if (is_ptr && ptr1_is_r) begin
      rem_sharers = {{(SHARERS_W - AGENT_W) {1'b0}}, owner};
    end
  end

  // masked holders and the entry without them
  wire [   GROUPS-1:0] owner_bit;
  wire [   GROUPS-1:0] ptr1_bit;
  wire                 owner_masked;
  wire                 ptr1_masked;
  wire [   GROUPS-1:0] vec_masked;
  wire [   GROUPS-1:0] vec_left;
  reg                  drain_hit;
  reg  [  ST_BITS-1:0] drain_state;
  reg  [SHARERS_W-1:0] drain_sharers;
  reg  [  ST_BITS-1:0] left_state;
  reg  [SHARERS_W-1:0] left_sharers;

  assign owner_bit    = {{(GROUPS - 1) {1'b0}}, 1'b1} << owner[AGENT_W-1:GROUP_SHIFT];
  assign ptr1_bit     = {{(GROUPS - 1) {1'b0}}, 1'b1} << ptr1[AGENT_W-1:GROUP_SHIFT];
  assign owner_masked = |(owner_bit & mask);
  assign ptr1_masked  = ptr1_v && (|(ptr1_bit & mask));
  assign vec_masked   = vec & mask;
  assign vec_left     = vec & ~mask;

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
    end else if (is_ptr) begin
      drain_hit = owner_masked || ptr1_masked;
      if (owner_masked && ptr1_masked) begin
        drain_sharers = {{(SHARERS_W - 2 * AGENT_W - 1) {1'b0}}, 1'b1, ptr1, owner};
      end else if (owner_masked) begin
        drain_sharers = {{(SHARERS_W - AGENT_W) {1'b0}}, owner};
        if (ptr1_v) begin
          left_state   = `BZ_ST_PTR;
          left_sharers = {{(SHARERS_W - AGENT_W) {1'b0}}, ptr1};
        end
      end else begin
        drain_sharers = {{(SHARERS_W - AGENT_W) {1'b0}}, ptr1};
        left_state = `BZ_ST_PTR;
        left_sharers = {{(SHARERS_W - AGENT_W) {1'b0}}, owner};
      end
    end else if (is_coarse) begin
      drain_hit = |vec_masked;
      drain_sharers = {1'b0, vec_masked};
      if (|vec_left) begin
        left_state   = `BZ_ST_COARSE;
        left_sharers = {1'b0, vec_left};
      end
    end
  end

  // masked holder count
  reg [CNT_W-1:0] masked_groups;

  always @* begin
    masked_groups = {CNT_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      masked_groups = masked_groups + {{(CNT_W - 1) {1'b0}}, vec_masked[g]};
    end
  end

  // transaction table
  wire [SHARERS_W-1:0] unique_r_sharers;
  wire [  ST_BITS-1:0] old_state;
  wire [SHARERS_W-1:0] old_sharers;

  assign unique_r_sharers = {{(SHARERS_W - AGENT_W) {1'b0}}, agent};
  assign old_state        = hit ? state : `BZ_ST_INV;
  assign old_sharers      = hit ? sharers : {SHARERS_W{1'b0}};

  always @* begin
    act         = `BZ_ACT_ERR;
    grant       = `BZ_GRANT_COPY;
    snp_cnt     = {CNT_W{1'b0}};
    new_state   = old_state;
    new_sharers = old_sharers;
    out_state   = old_state;
    out_sharers = old_sharers;
    if (op == `BZ_SFOP_REMOVE) begin
      act         = `BZ_ACT_NONE;
      new_state   = rem_state;
      new_sharers = rem_sharers;
    end else if (drained) begin
      act = `BZ_ACT_ERR;
    end else begin
      case (req_op)
        `BZ_OP_RD_SHARED: begin
          if (is_unique && !owner_is_r) begin
            act         = `BZ_ACT_FWD;
            grant       = `BZ_GRANT_S;
            snp_cnt     = CNT_ONE;
            new_state   = add_state;
            new_sharers = add_sharers;
          end else if (is_shared) begin
            act         = `BZ_ACT_RD;
            grant       = `BZ_GRANT_S;
            new_state   = add_state;
            new_sharers = add_sharers;
          end else begin
            act         = `BZ_ACT_RD;
            grant       = `BZ_GRANT_E;
            new_state   = `BZ_ST_UNIQUE;
            new_sharers = unique_r_sharers;
          end
        end
        `BZ_OP_RD_UNIQUE, `BZ_OP_UPGRADE: begin
          grant       = `BZ_GRANT_E;
          new_state   = `BZ_ST_UNIQUE;
          new_sharers = unique_r_sharers;
          if (is_unique && !owner_is_r) begin
            act     = `BZ_ACT_FWD;
            snp_cnt = CNT_ONE;
          end else if ((req_op == `BZ_OP_UPGRADE) && is_ptr && ptr_names_r) begin
            act     = `BZ_ACT_INV_COMP;
            snp_cnt = count_others;
          end else if (is_shared) begin
            act     = `BZ_ACT_INV_RD;
            snp_cnt = count_others;
          end else begin
            act = `BZ_ACT_RD;
          end
        end
        `BZ_OP_RD_ONCE: begin
          if (is_unique && !owner_is_r) begin
            act     = `BZ_ACT_FWD;
            snp_cnt = CNT_ONE;
          end else begin
            act = `BZ_ACT_RD;
          end
        end
        `BZ_OP_WRITEBACK: begin
          if (is_unique && owner_is_r) begin
            act         = `BZ_ACT_SEND_DATA;
            new_state   = `BZ_ST_INV;
            new_sharers = {SHARERS_W{1'b0}};
          end else begin
            act         = `BZ_ACT_COMP;
            new_state   = rem_state;
            new_sharers = rem_sharers;
          end
        end
        `BZ_OP_EVICT: begin
          act         = `BZ_ACT_COMP;
          new_state   = rem_state;
          new_sharers = rem_sharers;
        end
        `BZ_OP_ATOMIC: begin
          act         = `BZ_ACT_RECALL_RD;
          snp_cnt     = count_all;
          new_state   = `BZ_ST_INV;
          new_sharers = {SHARERS_W{1'b0}};
        end
        `BZ_OP_IO_READ: begin
          if (is_unique) begin
            act     = `BZ_ACT_COPY;
            snp_cnt = CNT_ONE;
          end else begin
            act = `BZ_ACT_RD;
          end
        end
        `BZ_OP_IO_WRITE, `BZ_OP_IO_WRITE_PART: begin
          act         = `BZ_ACT_INV_WR;
          snp_cnt     = count_all;
          new_state   = `BZ_ST_INV;
          new_sharers = {SHARERS_W{1'b0}};
        end
        `BZ_OP_DRAIN: begin
          act = `BZ_ACT_NONE;
          if (drain_hit) begin
            act         = `BZ_ACT_DRAIN;
            new_state   = left_state;
            new_sharers = left_sharers;
            out_state   = drain_state;
            out_sharers = drain_sharers;
            if (is_unique) begin
              snp_cnt = CNT_ONE;
            end else if (is_ptr) begin
              snp_cnt = (owner_masked && ptr1_masked) ? (CNT_ONE + CNT_ONE) : CNT_ONE;
            end else begin
              snp_cnt = masked_groups << 2;
            end
          end
        end
        default: begin
          act = `BZ_ACT_ERR;
        end
      endcase
    end
  end

  assign keep  = (new_state != `BZ_ST_INV) && (act != `BZ_ACT_ERR);
  assign touch = (op != `BZ_SFOP_REMOVE) && (act != `BZ_ACT_ERR) && (hit || keep);
  assign write = (act != `BZ_ACT_ERR) && (hit || keep);

endmodule
