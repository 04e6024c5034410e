`include "bz_defs.vh"

module bz_snoop_gen (
    input wire clk,
    input wire rst_n,

    // tracker jobs
    input  wire                   job_valid,
    output wire                   job_ready,
    input  wire [  `BZ_HID_W-1:0] job_hid,
    input  wire [   `BZ_LA_W-1:0] job_la,
    input  wire [`BZ_SNPOP_W-1:0] job_op,
    input  wire                   job_coarse,
    input  wire [`BZ_AGENT_W-1:0] job_ptr0,
    input  wire                   job_ptr0_v,
    input  wire [`BZ_AGENT_W-1:0] job_ptr1,
    input  wire                   job_ptr1_v,
    input  wire [ `BZ_GROUPS-1:0] job_vec,
    input  wire [`BZ_AGENT_W-1:0] job_excl,
    input  wire                   job_excl_v,
    input  wire [`BZ_AGENT_W-1:0] job_fwd_tgt,
    input  wire [  `BZ_TXN_W-1:0] job_fwd_txn,

    // recall jobs
    input  wire                   rj_valid,
    output wire                   rj_ready,
    input  wire [  `BZ_HID_W-1:0] rj_hid,
    input  wire [   `BZ_LA_W-1:0] rj_la,
    input  wire [`BZ_SNPOP_W-1:0] rj_op,
    input  wire                   rj_coarse,
    input  wire [`BZ_AGENT_W-1:0] rj_ptr0,
    input  wire                   rj_ptr0_v,
    input  wire [`BZ_AGENT_W-1:0] rj_ptr1,
    input  wire                   rj_ptr1_v,
    input  wire [ `BZ_GROUPS-1:0] rj_vec,
    input  wire [`BZ_AGENT_W-1:0] rj_excl,
    input  wire                   rj_excl_v,

    // one snoop per cycle to egress
    output wire                 snp_valid,
    input  wire                 snp_ready,
    output wire [`BZ_SNP_W-1:0] snp_flit
);

  localparam DEPTH = 4;
  localparam PTR_W = 2;
  localparam A = `BZ_AGENTS;

  // job record fields, low to high
  localparam F_HID = 0;
  localparam F_LA = F_HID + `BZ_HID_W;
  localparam F_OP = F_LA + `BZ_LA_W;
  localparam F_COARSE = F_OP + `BZ_SNPOP_W;
  localparam F_PTR0 = F_COARSE + 1;
  localparam F_PTR0_V = F_PTR0 + `BZ_AGENT_W;
  localparam F_PTR1 = F_PTR0_V + 1;
  localparam F_PTR1_V = F_PTR1 + `BZ_AGENT_W;
  localparam F_VEC = F_PTR1_V + 1;
  localparam F_EXCL = F_VEC + `BZ_GROUPS;
  localparam F_EXCL_V = F_EXCL + `BZ_AGENT_W;
  localparam F_FWD_TGT = F_EXCL_V + 1;
  localparam F_FWD_TXN = F_FWD_TGT + `BZ_AGENT_W;
  localparam JOB_W = F_FWD_TXN + `BZ_TXN_W;

  reg  [JOB_W-1:0] fifo_mem                                           [0:DEPTH-1];
  reg  [PTR_W-1:0] wr_ptr_reg;
  reg  [PTR_W-1:0] rd_ptr_reg;
  reg  [  PTR_W:0] count_reg;
  reg              rj_first_reg;
  reg  [    A-1:0] sent_reg;

  wire             full = count_reg == DEPTH[PTR_W:0];
  wire             empty = count_reg == {(PTR_W + 1) {1'b0}};

  // one job enters per cycle, tracker and recall alternate when both wait
  wire             take_rj = rj_valid && (!job_valid || rj_first_reg);
  wire             take_job = job_valid && !take_rj;

  assign job_ready = !full && !take_rj;
  assign rj_ready  = !full && take_rj;

  wire push = !full && (take_rj || take_job);

  wire [JOB_W-1:0] job_rec = {
    job_fwd_txn,
    job_fwd_tgt,
    job_excl_v,
    job_excl,
    job_vec,
    job_ptr1_v,
    job_ptr1,
    job_ptr0_v,
    job_ptr0,
    job_coarse,
    job_op,
    job_la,
    job_hid
  };

  wire [JOB_W-1:0] rj_rec = {
    {`BZ_TXN_W{1'b0}},
    {`BZ_AGENT_W{1'b0}},
    rj_excl_v,
    rj_excl,
    rj_vec,
    rj_ptr1_v,
    rj_ptr1,
    rj_ptr0_v,
    rj_ptr0,
    rj_coarse,
    rj_op,
    rj_la,
    rj_hid
  };

  // head job expanded into its target agents
  wire [JOB_W-1:0] head = fifo_mem[rd_ptr_reg];
  wire head_coarse = head[F_COARSE];
  wire [`BZ_AGENT_W-1:0] head_ptr0 = head[F_PTR0+:`BZ_AGENT_W];
  wire [`BZ_AGENT_W-1:0] head_ptr1 = head[F_PTR1+:`BZ_AGENT_W];
  wire [`BZ_GROUPS-1:0] head_vec = head[F_VEC+:`BZ_GROUPS];
  wire [`BZ_AGENT_W-1:0] head_excl = head[F_EXCL+:`BZ_AGENT_W];

  reg [A-1:0] targets;
  reg [A-1:0] pick;
  reg [`BZ_AGENT_W-1:0] pick_idx;
  reg found;
  integer g;
  integer i;

  wire [A-1:0] one = {{(A - 1) {1'b0}}, 1'b1};
  wire [A-1:0] ptr_targets = ({A{head[F_PTR0_V]}} & (one << head_ptr0)) |
                             ({A{head[F_PTR1_V]}} & (one << head_ptr1));
  wire [A-1:0] excluded = {A{head[F_EXCL_V]}} & (one << head_excl);
  reg [A-1:0] group_targets;

  always @* begin
    for (g = 0; g < `BZ_GROUPS; g = g + 1) begin
      group_targets[g*`BZ_GROUP_W+:`BZ_GROUP_W] = {`BZ_GROUP_W{head_vec[g]}};
    end
  end

  always @* begin
    targets = (head_coarse ? group_targets : ptr_targets) & ~excluded & ~sent_reg;
  end

  always @* begin
    pick     = {A{1'b0}};
    pick_idx = {`BZ_AGENT_W{1'b0}};
    found    = 1'b0;
    for (i = 0; i < A; i = i + 1) begin
      if (targets[i] && !found) begin
        pick[i]  = 1'b1;
        pick_idx = i[`BZ_AGENT_W-1:0];
        found    = 1'b1;
      end
    end
  end

  wire head_last = (targets & ~pick) == {A{1'b0}};
  wire snp_fire = snp_valid && snp_ready;
  wire pop = !empty && (!found || (snp_fire && head_last));

  assign snp_valid = !empty && found;

  reg [ `BZ_SNP_W-1:0] flit;
  reg [`BZ_MHID_W-1:0] mesh_hid;
  always @* begin
    mesh_hid                = {`BZ_MHID_W{1'b0}};
    mesh_hid[`BZ_HID_W-1:0] = head[F_HID+:`BZ_HID_W];
    flit                    = {`BZ_SNP_W{1'b0}};
    flit[`BZ_SNP_OP]        = head[F_OP+:`BZ_SNPOP_W];
    flit[`BZ_SNP_TGT]       = pick_idx;
    flit[`BZ_SNP_HID]       = mesh_hid;
    flit[`BZ_SNP_LA]        = head[F_LA+:`BZ_LA_W];
    flit[`BZ_SNP_FWD_TGT]   = head[F_FWD_TGT+:`BZ_AGENT_W];
    flit[`BZ_SNP_FWD_TXN]   = head[F_FWD_TXN+:`BZ_TXN_W];
  end

  assign snp_flit = flit;

  always @(posedge clk) begin
    if (push) begin
      fifo_mem[wr_ptr_reg] <= take_rj ? rj_rec : job_rec;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg   <= {PTR_W{1'b0}};
      rd_ptr_reg   <= {PTR_W{1'b0}};
      count_reg    <= {(PTR_W + 1) {1'b0}};
      rj_first_reg <= 1'b0;
      sent_reg     <= {A{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
      if (job_valid && rj_valid && push) begin
        rj_first_reg <= !take_rj;
      end
      if (pop) begin
        sent_reg <= {A{1'b0}};
      end else if (snp_fire) begin
        sent_reg <= sent_reg | pick;
      end
    end
  end

endmodule
