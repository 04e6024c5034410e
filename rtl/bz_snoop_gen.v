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
    input  wire                   job_ptr0_valid,
    input  wire [`BZ_AGENT_W-1:0] job_ptr1,
    input  wire                   job_ptr1_valid,
    input  wire [ `BZ_GROUPS-1:0] job_vector,
    input  wire [`BZ_AGENT_W-1:0] job_exclude,
    input  wire                   job_exclude_valid,
    input  wire [`BZ_AGENT_W-1:0] job_fwd_tgt,
    input  wire [  `BZ_TXN_W-1:0] job_fwd_txn,

    // recall jobs
    input  wire                   recall_job_valid,
    output wire                   recall_job_ready,
    input  wire [  `BZ_HID_W-1:0] recall_job_hid,
    input  wire [   `BZ_LA_W-1:0] recall_job_la,
    input  wire [`BZ_SNPOP_W-1:0] recall_job_op,
    input  wire                   recall_job_coarse,
    input  wire [`BZ_AGENT_W-1:0] recall_job_ptr0,
    input  wire                   recall_job_ptr0_valid,
    input  wire [`BZ_AGENT_W-1:0] recall_job_ptr1,
    input  wire                   recall_job_ptr1_valid,
    input  wire [ `BZ_GROUPS-1:0] recall_job_vector,
    input  wire [`BZ_AGENT_W-1:0] recall_job_exclude,
    input  wire                   recall_job_exclude_valid,

    // one snoop per cycle to the mesh, with the link credits of the snoop channel
    output wire                 snp_valid,
    output wire [`BZ_SNP_W-1:0] snp_flit,
    input  wire                 snp_credit,
    output wire                 snp_stall
);

  localparam DEPTH = 4;
  localparam POINTER_W = 2;
  localparam AGENTS = `BZ_AGENTS;
  localparam CREDIT_W = `BZ_LINK_CREDIT_W;
  localparam [CREDIT_W-1:0] CREDIT_ZERO = {CREDIT_W{1'b0}};
  localparam [CREDIT_W-1:0] CREDIT_ONE = {{(CREDIT_W - 1) {1'b0}}, 1'b1};

  // job record fields, low to high
  localparam FIELD_HID = 0;
  localparam FIELD_LA = FIELD_HID + `BZ_HID_W;
  localparam FIELD_OP = FIELD_LA + `BZ_LA_W;
  localparam FIELD_COARSE = FIELD_OP + `BZ_SNPOP_W;
  localparam FIELD_PTR0 = FIELD_COARSE + 1;
  localparam FIELD_PTR0_VALID = FIELD_PTR0 + `BZ_AGENT_W;
  localparam FIELD_PTR1 = FIELD_PTR0_VALID + 1;
  localparam FIELD_PTR1_VALID = FIELD_PTR1 + `BZ_AGENT_W;
  localparam FIELD_VECTOR = FIELD_PTR1_VALID + 1;
  localparam FIELD_EXCLUDE = FIELD_VECTOR + `BZ_GROUPS;
  localparam FIELD_EXCLUDE_VALID = FIELD_EXCLUDE + `BZ_AGENT_W;
  localparam FIELD_FWD_TGT = FIELD_EXCLUDE_VALID + 1;
  localparam FIELD_FWD_TXN = FIELD_FWD_TGT + `BZ_AGENT_W;
  localparam JOB_W = FIELD_FWD_TXN + `BZ_TXN_W;

  reg  [    JOB_W-1:0] fifo_mem                                                   [0:DEPTH-1];
  reg  [POINTER_W-1:0] wr_pointer_reg;
  reg  [POINTER_W-1:0] rd_pointer_reg;
  reg  [  POINTER_W:0] count_reg;
  reg  [  POINTER_W:0] count_next;
  reg                  recall_job_first_reg;
  reg  [   AGENTS-1:0] sent_reg;
  reg                  job_ready_reg;
  reg                  recall_job_ready_reg;
  reg                  snp_valid_reg;
  reg  [`BZ_SNP_W-1:0] snp_flit_reg;
  reg  [ CREDIT_W-1:0] credit_reg;
  reg  [ CREDIT_W-1:0] credit_next;
  reg                  credit_ok_reg;
  reg                  stall_reg;

  wire                 empty = count_reg == {(POINTER_W + 1) {1'b0}};

  // readies are registered, one of the two per cycle
  wire                 take_recall_job = recall_job_valid && recall_job_ready_reg;
  wire                 take_job = job_valid && job_ready_reg;
  wire                 take = take_recall_job || take_job;

  assign job_ready = job_ready_reg;
  assign recall_job_ready = recall_job_ready_reg;

  wire [JOB_W-1:0] job_record = {
    job_fwd_txn,
    job_fwd_tgt,
    job_exclude_valid,
    job_exclude,
    job_vector,
    job_ptr1_valid,
    job_ptr1,
    job_ptr0_valid,
    job_ptr0,
    job_coarse,
    job_op,
    job_la,
    job_hid
  };

  wire [JOB_W-1:0] recall_job_record = {
    {`BZ_TXN_W{1'b0}},
    {`BZ_AGENT_W{1'b0}},
    recall_job_exclude_valid,
    recall_job_exclude,
    recall_job_vector,
    recall_job_ptr1_valid,
    recall_job_ptr1,
    recall_job_ptr0_valid,
    recall_job_ptr0,
    recall_job_coarse,
    recall_job_op,
    recall_job_la,
    recall_job_hid
  };

  // The head job, or with an empty queue the job taken in this cycle, is
  // expanded into its target agents and the next snoop goes to the output
  // register.
  wire [JOB_W-1:0] in_record = take_recall_job ? recall_job_record : job_record;
  wire [JOB_W-1:0] source = empty ? in_record : fifo_mem[rd_pointer_reg];
  wire [AGENTS-1:0] source_sent = empty ? {AGENTS{1'b0}} : sent_reg;
  wire source_valid = !empty || take;
  wire source_coarse = source[FIELD_COARSE];
  wire [`BZ_AGENT_W-1:0] source_ptr0 = source[FIELD_PTR0+:`BZ_AGENT_W];
  wire [`BZ_AGENT_W-1:0] source_ptr1 = source[FIELD_PTR1+:`BZ_AGENT_W];
  wire [`BZ_GROUPS-1:0] source_vector = source[FIELD_VECTOR+:`BZ_GROUPS];
  wire [`BZ_AGENT_W-1:0] source_exclude = source[FIELD_EXCLUDE+:`BZ_AGENT_W];

  reg [AGENTS-1:0] targets;
  reg [AGENTS-1:0] pick;
  reg [`BZ_AGENT_W-1:0] pick_idx;
  reg found;
  integer g;
  integer i;

  wire [AGENTS-1:0] one = {{(AGENTS - 1) {1'b0}}, 1'b1};
  wire [AGENTS-1:0] pointer_targets = ({AGENTS{source[FIELD_PTR0_VALID]}} & (one << source_ptr0)) |
                                      ({AGENTS{source[FIELD_PTR1_VALID]}} & (one << source_ptr1));
  wire [AGENTS-1:0] excluded = {AGENTS{source[FIELD_EXCLUDE_VALID]}} & (one << source_exclude);
  reg [AGENTS-1:0] group_targets;

  always @* begin
    for (g = 0; g < `BZ_GROUPS; g = g + 1) begin
      group_targets[g*`BZ_GROUP_W+:`BZ_GROUP_W] = {`BZ_GROUP_W{source_vector[g]}};
    end
  end

  always @* begin
    targets = (source_coarse ? group_targets : pointer_targets) & ~excluded & ~source_sent;
  end

  always @* begin
    pick     = {AGENTS{1'b0}};
    pick_idx = {`BZ_AGENT_W{1'b0}};
    found    = 1'b0;
    for (i = 0; i < AGENTS; i = i + 1) begin
      if (targets[i] && !found) begin
        pick[i]  = 1'b1;
        pick_idx = i[`BZ_AGENT_W-1:0];
        found    = 1'b1;
      end
    end
  end

  // the output register is the port register, loaded only with a link credit in hand
  wire source_last = (targets & ~pick) == {AGENTS{1'b0}};
  wire out_free = credit_ok_reg;
  wire send = source_valid && found && out_free;
  wire done = source_valid && (!found || (out_free && source_last));
  wire pop = !empty && done;
  wire push = take && !(empty && done);

  reg [`BZ_SNP_W-1:0] flit;
  reg [`BZ_MHID_W-1:0] mesh_hid;
  always @* begin
    mesh_hid                = {`BZ_MHID_W{1'b0}};
    mesh_hid[`BZ_HID_W-1:0] = source[FIELD_HID+:`BZ_HID_W];
    flit                    = {`BZ_SNP_W{1'b0}};
    flit[`BZ_SNP_OP]        = source[FIELD_OP+:`BZ_SNPOP_W];
    flit[`BZ_SNP_TGT]       = pick_idx;
    flit[`BZ_SNP_HID]       = mesh_hid;
    flit[`BZ_SNP_LA]        = source[FIELD_LA+:`BZ_LA_W];
    flit[`BZ_SNP_FWD_TGT]   = source[FIELD_FWD_TGT+:`BZ_AGENT_W];
    flit[`BZ_SNP_FWD_TXN]   = source[FIELD_FWD_TXN+:`BZ_TXN_W];
  end

  assign snp_valid = snp_valid_reg;
  assign snp_flit  = snp_flit_reg;
  assign snp_stall = stall_reg;

  // link credits
  always @* begin
    case ({
      snp_credit, send
    })
      2'b10:   credit_next = credit_reg + CREDIT_ONE;
      2'b01:   credit_next = credit_reg - CREDIT_ONE;
      default: credit_next = credit_reg;
    endcase
  end

  always @(posedge clk) begin
    if (send) begin
      snp_flit_reg <= flit;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      fifo_mem[wr_pointer_reg] <= in_record;
    end
  end

  // the next ready goes to a waiting requester, alternating when both wait
  wire recall_job_wait = recall_job_valid && !take_recall_job;
  wire job_wait = job_valid && !take_job;
  wire give_recall_job = recall_job_wait && (!job_wait || recall_job_first_reg);
  wire space_next = count_next != DEPTH[POINTER_W:0];

  always @* begin
    case ({
      push, pop
    })
      2'b10:   count_next = count_reg + 1'b1;
      2'b01:   count_next = count_reg - 1'b1;
      default: count_next = count_reg;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_pointer_reg       <= {POINTER_W{1'b0}};
      rd_pointer_reg       <= {POINTER_W{1'b0}};
      count_reg            <= {(POINTER_W + 1) {1'b0}};
      recall_job_first_reg <= 1'b0;
      sent_reg             <= {AGENTS{1'b0}};
      job_ready_reg        <= 1'b0;
      recall_job_ready_reg <= 1'b0;
      snp_valid_reg        <= 1'b0;
      credit_reg           <= CREDIT_ZERO;
      credit_ok_reg        <= 1'b0;
      stall_reg            <= 1'b0;
    end else begin
      if (push) begin
        wr_pointer_reg <= wr_pointer_reg + 1'b1;
      end
      if (pop) begin
        rd_pointer_reg <= rd_pointer_reg + 1'b1;
      end
      count_reg            <= count_next;
      job_ready_reg        <= space_next && !give_recall_job;
      recall_job_ready_reg <= space_next && give_recall_job;
      if (take_job && recall_job_valid) begin
        recall_job_first_reg <= 1'b1;
      end else if (take_recall_job) begin
        recall_job_first_reg <= 1'b0;
      end
      snp_valid_reg <= send;
      credit_reg    <= credit_next;
      credit_ok_reg <= credit_next != CREDIT_ZERO;
      stall_reg     <= source_valid && found && !credit_ok_reg;
      // a job taken into an empty queue keeps the snoop it sent at once
      if (pop || (empty && !push)) begin
        sent_reg <= {AGENTS{1'b0}};
      end else if (send) begin
        sent_reg <= source_sent | pick;
      end
    end
  end

endmodule
