`include "bz_defs.vh"

module bz_sf_update_prop_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   f3_valid,
    input logic                   f3_write,
    input logic                   f3_fix,
    input logic [ `BZ_SFOP_W-1:0] f2_op,
    input logic [   `BZ_OP_W-1:0] f2_req_op,
    input logic [ `BZ_KIND_W-1:0] f2_kind,
    input logic [`BZ_AGENT_W-1:0] f2_agent,
    input logic                   f2_drained,
    input logic [  `BZ_ROW_W-1:0] row_in,
    input logic [`BZ_SF_WAYS-1:0] keep_fixed,
    input logic                   fix,
    input logic                   hit,
    input logic [  `BZ_WAY_W-1:0] hit_way,
    input logic                   alloc,
    input logic [  `BZ_TAG_W-1:0] tag,
    input logic [  `BZ_ROW_W-1:0] row_out,
    input logic [  `BZ_WAY_W-1:0] way,
    input logic                   way_found
);

  localparam int WAYS = `BZ_SF_WAYS;
  localparam int ENTRY_W = `BZ_ENT_W;
  localparam int TAG_W = `BZ_TAG_W;
  localparam int STATE_W = `BZ_ST_W;
  localparam int SHARERS_W = `BZ_SHARERS_W;
  localparam int AGENT_W = `BZ_AGENT_W;
  localparam int STATE_LSB = SHARERS_W;
  localparam int TAG_LSB = SHARERS_W + STATE_W;

  function automatic logic entry_formed(logic [STATE_W-1:0] state, logic [SHARERS_W-1:0] sharers);
    case (state)
      `BZ_ST_INV: return sharers == '0;
      `BZ_ST_UNIQUE: return sharers[SHARERS_W-1:AGENT_W] == '0;
      `BZ_ST_PTR:
      return sharers[SHARERS_W-1:`BZ_SHARERS_PTR1_V+1] == '0 &&
          (sharers[`BZ_SHARERS_PTR1_V] ? sharers[`BZ_SHARERS_PTR1] != sharers[`BZ_SHARERS_PTR0] : sharers[`BZ_SHARERS_PTR1] == '0);
      default: return !sharers[SHARERS_W-1] && sharers[`BZ_SHARERS_VEC] != '0;
    endcase
  endfunction

  function automatic logic entry_names(logic [STATE_W-1:0] state, logic [SHARERS_W-1:0] sharers,
                                       logic [AGENT_W-1:0] who);
    logic [`BZ_GROUPS-1:0] vector = sharers[`BZ_SHARERS_VEC];
    case (state)
      `BZ_ST_INV: return 1'b0;
      `BZ_ST_UNIQUE: return sharers[`BZ_SHARERS_PTR0] == who;
      `BZ_ST_PTR:
      return sharers[`BZ_SHARERS_PTR0] == who || (sharers[`BZ_SHARERS_PTR1_V] && sharers[`BZ_SHARERS_PTR1] == who);
      default: return vector[who[AGENT_W-1-:`BZ_GROUP_W]];
    endcase
  endfunction

  // request of the access in F3, one cycle after its decision
  logic [ `BZ_SFOP_W-1:0] op;
  logic [   `BZ_OP_W-1:0] req_op;
  logic [ `BZ_KIND_W-1:0] kind;
  logic [`BZ_AGENT_W-1:0] agent;
  logic                   drained;

  always_ff @(posedge clk) begin
    op      <= f2_op;
    req_op  <= f2_req_op;
    kind    <= f2_kind;
    agent   <= f2_agent;
    drained <= f2_drained;
  end

  // the row is written at F4 when the access corrects it, hits or allocates
  logic wr;
  logic copy_read;

  assign wr = f3_valid && (f3_fix || f3_write);
  assign copy_read = f3_valid && f3_write && !f3_fix && op == `BZ_SFOP_LOOKUP && !drained &&
      kind == `BZ_KIND_AGENT &&
      (req_op == `BZ_OP_RD_SHARED || req_op == `BZ_OP_RD_UNIQUE || req_op == `BZ_OP_UPGRADE);

  function automatic logic entry_alone(logic [STATE_W-1:0] state, logic [SHARERS_W-1:0] sharers);
    return state != `BZ_ST_UNIQUE || sharers[SHARERS_W-1:AGENT_W] == '0;
  endfunction

  function automatic logic row_duplicate(logic [`BZ_ROW_W-1:0] row);
    for (int a = 0; a < WAYS; a++) begin
      for (int b = a + 1; b < WAYS; b++) begin
        if (row[a*ENTRY_W+STATE_LSB+:STATE_W] != `BZ_ST_INV && row[b*ENTRY_W+STATE_LSB+:STATE_W] != `BZ_ST_INV &&
            row[a*ENTRY_W+TAG_LSB+:TAG_W] == row[b*ENTRY_W+TAG_LSB+:TAG_W])
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // entries of the row in and out
  logic in_line;
  logic in_at_hit;
  logic out_alone;
  logic out_formed;
  logic out_duplicate;
  int   out_count;
  logic out_at_way;
  logic out_names;

  // A miscorrected entry (a legal ECC_INJ mask can make one) is no well-formed input, so the entry
  // rules are checked where the entry read was well formed, and a corrected entry is exempt.
  always_comb begin
    in_line = 1'b0;
    in_at_hit = 1'b0;
    out_alone = 1'b1;
    out_formed = 1'b1;
    out_count = 0;
    out_at_way = 1'b0;
    out_names = 1'b0;
    for (int a = 0; a < WAYS; a++) begin
      logic [STATE_W-1:0] in_state;
      logic [SHARERS_W-1:0] in_sharers;
      logic [TAG_W-1:0] in_tag;
      logic [STATE_W-1:0] out_state;
      logic [SHARERS_W-1:0] out_sharers;
      logic [TAG_W-1:0] out_tag;
      logic corrected;
      in_state = row_in[a*ENTRY_W+STATE_LSB+:STATE_W];
      in_sharers = row_in[a*ENTRY_W+:SHARERS_W];
      in_tag = row_in[a*ENTRY_W+TAG_LSB+:TAG_W];
      out_state = row_out[a*ENTRY_W+STATE_LSB+:STATE_W];
      out_sharers = row_out[a*ENTRY_W+:SHARERS_W];
      out_tag = row_out[a*ENTRY_W+TAG_LSB+:TAG_W];
      corrected = fix && keep_fixed[a];
      if (in_state != `BZ_ST_INV && in_tag == tag) begin
        in_line = 1'b1;
        if (int'(hit_way) == a) in_at_hit = 1'b1;
      end
      if (!entry_alone(out_state, out_sharers) && entry_alone(in_state, in_sharers) && !corrected)
        out_alone = 1'b0;
      if (!entry_formed(out_state, out_sharers) && entry_formed(in_state, in_sharers) && !corrected)
        out_formed = 1'b0;
      if (out_state != `BZ_ST_INV && out_tag == tag) begin
        out_count++;
        if (int'(way) == a) out_at_way = 1'b1;
        if (entry_names(out_state, out_sharers, agent)) out_names = 1'b1;
      end
    end
    out_duplicate = row_duplicate(row_out);
  end

  // the pipeline rules the proof takes as given: the row of a set is the newest one, so the line is
  // found where the lookup hit and nowhere on a miss, a retried access writes no entry, and a miss
  // goes ahead only with a way
  a_env_newest_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      f3_valid && f3_write |-> (hit ? in_at_hit : !in_line));
  a_env_fix_no_entry :
  assert property (@(posedge clk) disable iff (!rst_n) f3_valid && fix |-> !alloc && !f3_write);
  a_env_alloc_way :
  assert property (@(posedge clk) disable iff (!rst_n) f3_valid && alloc |-> way_found);

  // properties of the filter-entry proof, the entry rules in the form above
  a_owner_alone :
  assert property (@(posedge clk) disable iff (!rst_n) wr |-> out_alone);
  a_sharers_well_formed :
  assert property (@(posedge clk) disable iff (!rst_n) wr |-> out_formed);
  // every row written, a corrected one included, holds at most one valid entry of a tag
  a_no_duplicate_line :
  assert property (@(posedge clk) disable iff (!rst_n) wr |-> !out_duplicate);
  a_alloc_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr && alloc |-> out_count == 1 && out_at_way);
  a_requester_covered :
  assert property (@(posedge clk) disable iff (!rst_n) copy_read |-> out_names);

endmodule

bind bz_sf_pipe bz_sf_update_prop_chk u_sf_update_prop_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .f3_valid  (f3_valid_reg),
    .f3_write  (f3_write_reg),
    .f3_fix    (f3_fix_reg),
    .f2_op     (u_decide.op),
    .f2_req_op (u_decide.req_op),
    .f2_kind   (u_decide.kind),
    .f2_agent  (u_decide.agent),
    .f2_drained(u_decide.drained),
    .row_in    (u_update.row_in),
    .keep_fixed(u_update.keep_fixed),
    .fix       (u_update.fix),
    .hit       (u_update.hit),
    .hit_way   (u_update.hit_way),
    .alloc     (u_update.alloc),
    .tag       (u_update.tag),
    .row_out   (u_update.row_out),
    .way       (u_update.way),
    .way_found (u_update.way_found)
);
