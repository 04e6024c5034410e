`include "bz_defs.vh"

module bz_tb_mesh (
    input  logic                 clk,
    input  logic                 rst_n,

    // agent side
    input  logic                 agent_req_valid   [`BZ_AGENTS],
    output logic                 agent_req_ready   [`BZ_AGENTS],
    input  logic [`BZ_REQ_W-1:0] agent_req_flit    [`BZ_AGENTS],
    input  logic                 agent_rsp_valid   [`BZ_AGENTS],
    output logic                 agent_rsp_ready   [`BZ_AGENTS],
    input  logic [`BZ_RSP_W-1:0] agent_rsp_flit    [`BZ_AGENTS],
    input  logic                 agent_dat_valid   [`BZ_AGENTS],
    output logic                 agent_dat_ready   [`BZ_AGENTS],
    input  logic [`BZ_DAT_W-1:0] agent_dat_flit    [`BZ_AGENTS],
    output logic                 agent_snp_valid   [`BZ_AGENTS],
    output logic [`BZ_SNP_W-1:0] agent_snp_flit    [`BZ_AGENTS],
    output logic                 agent_rsp_in_valid[`BZ_AGENTS],
    output logic [`BZ_RSP_W-1:0] agent_rsp_in_flit [`BZ_AGENTS],
    output logic                 agent_dat_in_valid[`BZ_AGENTS],
    output logic [`BZ_DAT_W-1:0] agent_dat_in_flit [`BZ_AGENTS],

    // home side
    output logic                 s_req_valid,
    output logic [`BZ_REQ_W-1:0] s_req_flit,
    input  logic                 s_req_credit,
    output logic                 s_rsp_valid,
    output logic [`BZ_RSP_W-1:0] s_rsp_flit,
    input  logic                 s_rsp_credit,
    output logic                 s_dat_valid,
    output logic [`BZ_DAT_W-1:0] s_dat_flit,
    input  logic                 s_dat_credit,
    input  logic                 m_snp_valid,
    input  logic [`BZ_SNP_W-1:0] m_snp_flit,
    output logic                 m_snp_credit,
    input  logic                 m_rsp_valid,
    input  logic [`BZ_RSP_W-1:0] m_rsp_flit,
    output logic                 m_rsp_credit,
    input  logic                 m_dat_valid,
    input  logic [`BZ_DAT_W-1:0] m_dat_flit,
    output logic                 m_dat_credit,

    // owner to requester data, seen by the reference model only
    output logic                 fwd_valid,
    output logic [`BZ_DAT_W-1:0] fwd_flit
);

  import bz_tb_cfg_pkg::*;

  localparam int N = `BZ_AGENTS;
  localparam int W = `BZ_DAT_W;
  localparam int CH_REQ = 0;
  localparam int CH_RSP = 1;
  localparam int CH_DAT = 2;
  localparam int QUEUE_LIMIT = 4;

  typedef struct {
    logic [W-1:0] flit;
    longint       due;
  } msg_t;

  // inbound: per channel, per source agent
  msg_t   in_q      [3][N][$];
  longint in_last   [3][N];
  int     in_rr     [3];
  int     link_credit[3];
  bit     accept_ok [3][N];

  // outbound: per channel, per destination agent (data: home and forwarded)
  msg_t   out_q     [3][N][$];
  msg_t   fwd_q     [N][$];
  longint out_last  [3][N];
  longint fwd_last  [N];
  int     give_owed [3];
  int     home_held [3];
  int     dat_turn  [N];
  int     fwd_rr;

  // forwarded data accepted one flit per cycle
  int     fwd_pick;

  // cycles that responses to an agent are held in the mesh, set by tests
  int     rsp_hold[N];

  // most outbound credits out at once per channel (held by the home or riding on its flits), set by tests
  int     out_credit_limit[3];

  function automatic int link_limit(int ch);
    case (ch)
      CH_REQ:  return `BZ_LINK_CREDIT_REQ;
      CH_RSP:  return `BZ_LINK_CREDIT_RSP;
      default: return `BZ_LINK_CREDIT_DAT;
    endcase
  endfunction

  function automatic longint delay();
    if (mesh_fixed) return longint'(mesh_latency);
    return 1 + longint'(rnd(mesh_delay_max, RNG_MESH));
  endfunction

  function automatic bit is_forward(logic [W-1:0] flit);
    return flit[`BZ_DAT_OP] == `BZ_DAT_COMP_DATA;
  endfunction

  always_comb begin
    fwd_pick = -1;
    for (int k = 0; k < N; k++) begin
      int a;
      a = (fwd_rr + k) % N;
      if (fwd_pick < 0 && agent_dat_valid[a] && is_forward(W'(agent_dat_flit[a])) &&
          accept_ok[CH_DAT][a])
        fwd_pick = a;
    end
    for (int a = 0; a < N; a++) begin
      agent_req_ready[a] = accept_ok[CH_REQ][a];
      agent_rsp_ready[a] = accept_ok[CH_RSP][a];
      agent_dat_ready[a] = accept_ok[CH_DAT][a] &&
          (!is_forward(W'(agent_dat_flit[a])) || fwd_pick == a);
    end
  end

  function automatic void reset_all();
    for (int c = 0; c < 3; c++) begin
      for (int a = 0; a < N; a++) begin
        in_q[c][a].delete();
        out_q[c][a].delete();
        in_last[c][a]  = 0;
        out_last[c][a] = 0;
      end
      in_rr[c]       = 0;
      link_credit[c] = 0;
      give_owed[c]   = `BZ_LINK_CREDIT_MAX;
      home_held[c]   = 0;
    end
    for (int a = 0; a < N; a++) begin
      fwd_q[a].delete();
      fwd_last[a] = 0;
      dat_turn[a] = 0;
    end
  endfunction

  initial begin
    reset_all();
    foreach (rsp_hold[a]) rsp_hold[a] = 0;
    foreach (out_credit_limit[c]) out_credit_limit[c] = `BZ_LINK_CREDIT_MAX;
  end

  function automatic string describe();
    string text;
    text = "mesh:";
    for (int c = 0; c < 3; c++) begin
      int queued;
      int waiting;
      queued  = 0;
      waiting = 0;
      for (int a = 0; a < N; a++) begin
        queued  += in_q[c][a].size();
        waiting += out_q[c][a].size();
      end
      text = {text, $sformatf(" channel %0d: inbound %0d queued, %0d link credits; outbound %0d queued, %0d credits held by the home;",
                              c, queued, link_credit[c], waiting, home_held[c])};
    end
    return text;
  endfunction

  function automatic void accept(int ch, int a, logic [W-1:0] flit);
    msg_t msg;
    msg.flit = flit;
    msg.due  = cycle + delay();
    if (ch == CH_REQ) msg.due += longint'(req_delay_extra[a]);
    if (ch == CH_RSP) msg.due += longint'(rsp_delay_extra[a]);
    if (mesh_fixed && msg.due < in_last[ch][a]) msg.due = in_last[ch][a];
    in_last[ch][a] = msg.due;
    in_q[ch][a].push_back(msg);
  endfunction

  // Messages of one link may overtake each other in random mode, as the mesh allows.
  function automatic int first_due_in(int ch, int a);
    foreach (in_q[ch][a][i]) if (in_q[ch][a][i].due <= cycle) return i;
    return -1;
  endfunction

  function automatic int first_due_out(int ch, int a);
    foreach (out_q[ch][a][i]) if (out_q[ch][a][i].due <= cycle) return i;
    return -1;
  endfunction

  function automatic int first_due_fwd(int a);
    foreach (fwd_q[a][i]) if (fwd_q[a][i].due <= cycle) return i;
    return -1;
  endfunction

  // pick the next ready source of one inbound channel, -1 if none
  function automatic int next_source(int ch);
    for (int k = 0; k < N; k++) begin
      int a;
      a = (in_rr[ch] + k) % N;
      if (first_due_in(ch, a) >= 0) return a;
    end
    return -1;
  endfunction

  function automatic void home_flit(int ch, logic [W-1:0] flit, int dest);
    msg_t msg;
    if (home_held[ch] == 0) tb_error($sformatf("home sent on outbound channel %0d without credit", ch));
    else home_held[ch]--;
    if (dest < 0 || dest >= N) begin
      tb_error($sformatf("home flit on channel %0d to agent %0d", ch, dest));
      return;
    end
    msg.flit = flit;
    msg.due  = cycle + delay();
    if (ch == CH_RSP) msg.due += longint'(rsp_hold[dest]);
    if (mesh_fixed && msg.due < out_last[ch][dest]) msg.due = out_last[ch][dest];
    out_last[ch][dest] = msg.due;
    out_q[ch][dest].push_back(msg);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_all();
      s_req_valid  <= 1'b0;
      s_rsp_valid  <= 1'b0;
      s_dat_valid  <= 1'b0;
      m_snp_credit <= 1'b0;
      m_rsp_credit <= 1'b0;
      m_dat_credit <= 1'b0;
      fwd_valid    <= 1'b0;
      fwd_rr       <= 0;
      for (int c = 0; c < 3; c++) for (int a = 0; a < N; a++) accept_ok[c][a] <= 1'b0;
      for (int a = 0; a < N; a++) begin
        agent_snp_valid[a]    <= 1'b0;
        agent_rsp_in_valid[a] <= 1'b0;
        agent_dat_in_valid[a] <= 1'b0;
      end
    end else begin
      int pick;
      logic sent [3];
      logic [W-1:0] flit_out [3];

      // agent to mesh
      fwd_valid <= 1'b0;
      for (int a = 0; a < N; a++) begin
        if (agent_req_valid[a] && agent_req_ready[a]) accept(CH_REQ, a, W'(agent_req_flit[a]));
        if (agent_rsp_valid[a] && agent_rsp_ready[a]) accept(CH_RSP, a, W'(agent_rsp_flit[a]));
        if (agent_dat_valid[a] && agent_dat_ready[a]) begin
          if (is_forward(agent_dat_flit[a])) begin
            msg_t msg;
            int dest;
            dest     = int'(agent_dat_flit[a][`BZ_DAT_NODE]);
            msg.flit = agent_dat_flit[a];
            msg.due  = cycle + delay();
            if (mesh_fixed && msg.due < fwd_last[dest]) msg.due = fwd_last[dest];
            fwd_last[dest] = msg.due;
            fwd_q[dest].push_back(msg);
            fwd_valid <= 1'b1;
            fwd_flit  <= agent_dat_flit[a];
            fwd_rr    <= (a + 1) % N;
          end else begin
            accept(CH_DAT, a, agent_dat_flit[a]);
          end
        end
      end

      // mesh to home under link credits
      if (s_req_credit) link_credit[CH_REQ]++;
      if (s_rsp_credit) link_credit[CH_RSP]++;
      if (s_dat_credit) link_credit[CH_DAT]++;
      for (int c = 0; c < 3; c++) begin
        if (link_credit[c] > link_limit(c))
          tb_error($sformatf("home gave %0d credits on inbound channel %0d", link_credit[c], c));
        sent[c]     = 0;
        flit_out[c] = '0;
        if (link_credit[c] > 0) begin
          pick = next_source(c);
          if (pick >= 0) begin
            int index;
            index = first_due_in(c, pick);
            flit_out[c] = in_q[c][pick][index].flit;
            in_q[c][pick].delete(index);
            link_credit[c]--;
            in_rr[c] = (pick + 1) % N;
            sent[c]  = 1;
          end
        end
      end
      s_req_valid <= sent[CH_REQ];
      s_req_flit  <= flit_out[CH_REQ][`BZ_REQ_W-1:0];
      s_rsp_valid <= sent[CH_RSP];
      s_rsp_flit  <= flit_out[CH_RSP][`BZ_RSP_W-1:0];
      s_dat_valid <= sent[CH_DAT];
      s_dat_flit  <= flit_out[CH_DAT];

      // home to mesh
      if (m_snp_valid) home_flit(CH_REQ, W'(m_snp_flit), int'(m_snp_flit[`BZ_SNP_TGT]));
      if (m_rsp_valid) home_flit(CH_RSP, W'(m_rsp_flit), int'(m_rsp_flit[`BZ_RSP_NODE]));
      if (m_dat_valid) home_flit(CH_DAT, m_dat_flit, int'(m_dat_flit[`BZ_DAT_NODE]));

      // mesh to agents, one flit per agent and channel per cycle
      for (int a = 0; a < N; a++) begin
        int snp_index;
        int rsp_index;
        int home_index;
        int fwd_index;
        snp_index  = first_due_out(CH_REQ, a);
        rsp_index  = first_due_out(CH_RSP, a);
        home_index = first_due_out(CH_DAT, a);
        fwd_index  = first_due_fwd(a);
        agent_snp_valid[a] <= 1'b0;
        if (snp_index >= 0) begin
          agent_snp_valid[a] <= 1'b1;
          agent_snp_flit[a]  <= out_q[CH_REQ][a][snp_index].flit[`BZ_SNP_W-1:0];
          out_q[CH_REQ][a].delete(snp_index);
          give_owed[CH_REQ]++;
        end
        agent_rsp_in_valid[a] <= 1'b0;
        if (rsp_index >= 0) begin
          agent_rsp_in_valid[a] <= 1'b1;
          agent_rsp_in_flit[a]  <= out_q[CH_RSP][a][rsp_index].flit[`BZ_RSP_W-1:0];
          out_q[CH_RSP][a].delete(rsp_index);
          give_owed[CH_RSP]++;
        end
        agent_dat_in_valid[a] <= 1'b0;
        if (home_index >= 0 && (fwd_index < 0 || dat_turn[a] == 0)) begin
          agent_dat_in_valid[a] <= 1'b1;
          agent_dat_in_flit[a]  <= out_q[CH_DAT][a][home_index].flit;
          out_q[CH_DAT][a].delete(home_index);
          give_owed[CH_DAT]++;
          dat_turn[a] = 1;
        end else if (fwd_index >= 0) begin
          agent_dat_in_valid[a] <= 1'b1;
          agent_dat_in_flit[a]  <= fwd_q[a][fwd_index].flit;
          fwd_q[a].delete(fwd_index);
          dat_turn[a] = 0;
        end
      end

      // outbound credits back to the home, one pulse per cycle
      m_snp_credit <= 1'b0;
      m_rsp_credit <= 1'b0;
      m_dat_credit <= 1'b0;
      for (int c = 0; c < 3; c++) begin
        if (give_owed[c] > 0 && `BZ_LINK_CREDIT_MAX - give_owed[c] < out_credit_limit[c] &&
            !(!mesh_fixed && chance(mesh_bp_pct, RNG_MESH))) begin
          give_owed[c]--;
          home_held[c]++;
          case (c)
            CH_REQ:  m_snp_credit <= 1'b1;
            CH_RSP:  m_rsp_credit <= 1'b1;
            default: m_dat_credit <= 1'b1;
          endcase
        end
      end

      // backpressure toward the agents
      for (int c = 0; c < 3; c++)
      for (int a = 0; a < N; a++)
      accept_ok[c][a] <= in_q[c][a].size() < QUEUE_LIMIT &&
          (mesh_fixed || !chance(mesh_bp_pct, RNG_MESH));
    end
  end

endmodule
