`include "bz_defs.vh"

module bz_mp_tb;

  localparam int HIDS = `BZ_TRK_N + `BZ_RECALL_N;
  localparam int LINES = `BZ_DB_N;
  localparam int TABLE_N = 16;
  localparam int TIMEOUT = 200000;

  typedef logic [511:0] line_t;
  typedef logic [`BZ_SLICE_ADDR_W-1:0] slice_addr_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [`BZ_SLICE_W-1:0] slice_id = 4'h9;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // dut ports
  logic [`BZ_HID_W-1:0] m_axi_awid;
  logic [`BZ_PA_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awvalid;
  logic m_axi_awready = 1'b0;
  logic [`BZ_DATA_W-1:0] m_axi_wdata;
  logic [`BZ_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready = 1'b0;
  logic [`BZ_HID_W-1:0] m_axi_bid = '0;
  logic [1:0] m_axi_bresp = '0;
  logic m_axi_bvalid = 1'b0;
  logic m_axi_bready;
  logic [`BZ_HID_W-1:0] m_axi_arid;
  logic [`BZ_PA_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_arready = 1'b0;
  logic [`BZ_HID_W-1:0] m_axi_rid = '0;
  logic [`BZ_DATA_W-1:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = '0;
  logic m_axi_rlast = 1'b0;
  logic m_axi_rvalid = 1'b0;
  logic m_axi_rready;

  logic rd_valid = 1'b0;
  logic rd_ready;
  logic [`BZ_HID_W-1:0] rd_hid = '0;
  logic [`BZ_SLICE_ADDR_W-1:0] rd_slice_addr = '0;
  logic rd_to_buffer = 1'b0;
  logic [`BZ_DB_W-1:0] rd_line = '0;
  logic [`BZ_AGENT_W-1:0] rd_tgt = '0;
  logic [`BZ_TXN_W-1:0] rd_txn = '0;
  logic [`BZ_GRANT_W-1:0] rd_grant = '0;
  logic rd_done_valid;
  logic [`BZ_HID_W-1:0] rd_done_hid;
  logic rd_done_err;
  logic [`BZ_LA_W-1:0] rd_done_la;
  logic rd_err_valid;

  logic mem_write_valid = 1'b0;
  logic mem_write_ready;
  logic [`BZ_HID_W-1:0] mem_write_hid = '0;
  logic [`BZ_SLICE_ADDR_W-1:0] mem_write_slice_addr = '0;
  logic [`BZ_DB_W-1:0] mem_write_line = '0;
  logic mem_write_release = 1'b0;
  logic recall_write_valid = 1'b0;
  logic recall_write_ready;
  logic [`BZ_HID_W-1:0] recall_write_hid = '0;
  logic [`BZ_SLICE_ADDR_W-1:0] recall_write_slice_addr = '0;
  logic [`BZ_DB_W-1:0] recall_write_line = '0;
  logic recall_write_release = 1'b0;
  logic wr_accept_valid;
  logic [`BZ_HID_W-1:0] wr_accept_hid;
  logic wr_read_valid;
  logic [`BZ_HID_W-1:0] wr_read_hid;
  logic wr_done_valid;
  logic [`BZ_LA_W-1:0] wr_done_la;
  logic [`BZ_HID_W-1:0] wr_done_hid;
  logic wr_done_err;
  logic wr_err_valid;

  logic stream_valid;
  logic stream_ready = 1'b0;
  logic [`BZ_DAT_W-1:0] stream_flit;

  logic buffer_write_valid;
  logic buffer_write_ready = 1'b0;
  logic [`BZ_DB_W-1:0] buffer_write_line;
  logic buffer_write_beat;
  logic [`BZ_DATA_W-1:0] buffer_write_data;
  logic buffer_write_err;
  logic buffer_read_valid;
  logic buffer_read_ready = 1'b0;
  logic [`BZ_DB_W-1:0] buffer_read_line;
  logic buffer_read_beat;
  logic buffer_read_release;
  logic buffer_read_rvalid = 1'b0;
  logic [`BZ_DATA_W-1:0] buffer_read_data = '0;
  logic [`BZ_STRB_W-1:0] buffer_read_strb = '0;

  bz_mem_port u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_id     (slice_id),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_hid       (rd_hid),
      .rd_slice_addr       (rd_slice_addr),
      .rd_to_buffer (rd_to_buffer),
      .rd_line      (rd_line),
      .rd_tgt       (rd_tgt),
      .rd_txn       (rd_txn),
      .rd_grant     (rd_grant),
      .rd_done_valid(rd_done_valid),
      .rd_done_hid  (rd_done_hid),
      .rd_done_err  (rd_done_err),
      .rd_done_la   (rd_done_la),
      .rd_err_valid (rd_err_valid),
      .mem_write_valid    (mem_write_valid),
      .mem_write_ready    (mem_write_ready),
      .mem_write_hid      (mem_write_hid),
      .mem_write_slice_addr      (mem_write_slice_addr),
      .mem_write_line     (mem_write_line),
      .mem_write_release  (mem_write_release),
      .recall_write_valid    (recall_write_valid),
      .recall_write_ready    (recall_write_ready),
      .recall_write_hid      (recall_write_hid),
      .recall_write_slice_addr      (recall_write_slice_addr),
      .recall_write_line     (recall_write_line),
      .recall_write_release  (recall_write_release),
      .wr_accept_valid(wr_accept_valid),
      .wr_accept_hid(wr_accept_hid),
      .wr_read_valid(wr_read_valid),
      .wr_read_hid  (wr_read_hid),
      .wr_done_valid(wr_done_valid),
      .wr_done_hid  (wr_done_hid),
      .wr_done_err  (wr_done_err),
      .wr_done_la   (wr_done_la),
      .wr_err_valid (wr_err_valid),
      .stream_valid (stream_valid),
      .stream_ready (stream_ready),
      .stream_flit  (stream_flit),
      .buffer_write_valid     (buffer_write_valid),
      .buffer_write_ready     (buffer_write_ready),
      .buffer_write_line      (buffer_write_line),
      .buffer_write_beat      (buffer_write_beat),
      .buffer_write_data      (buffer_write_data),
      .buffer_write_err       (buffer_write_err),
      .buffer_read_valid     (buffer_read_valid),
      .buffer_read_ready     (buffer_read_ready),
      .buffer_read_line      (buffer_read_line),
      .buffer_read_beat      (buffer_read_beat),
      .buffer_read_release   (buffer_read_release),
      .buffer_read_rvalid    (buffer_read_rvalid),
      .buffer_read_data      (buffer_read_data),
      .buffer_read_strb      (buffer_read_strb)
  );

  // error bookkeeping
  int errors = 0;
  bit debug = 1'b0;
  initial debug = $test$plusargs("debug");

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("[%0d] ERROR: %s", cycle, msg);
  endfunction

  // address helpers written from the specification
  function automatic logic [3:0] slice_of(logic [`BZ_LA_W-1:0] la);
    logic [3:0] s = '0;
    for (int n = 0; n < 10; n++) s ^= la[n*4+:4];
    return s;
  endfunction

  function automatic line_t initial_line(slice_addr_t slice_addr);
    line_t v;
    for (int w = 0; w < 16; w++)
    v[w*32+:32] = slice_addr[31:0] * 32'h9e3779b1 + w * 32'h01000193 + 32'h5a5a;
    return v;
  endfunction

  function automatic line_t random_line();
    line_t v;
    for (int w = 0; w < 16; w++) v[w*32+:32] = $urandom;
    return v;
  endfunction

  // configuration of the models, percent of cycles ready or valid
  int ar_rate = 100;
  int r_rate = 100;
  int aw_rate = 100;
  int w_rate = 100;
  int b_rate = 100;
  int str_rate = 100;
  int buffer_write_rate = 100;
  int buffer_read_rate = 100;
  int req_rate = 100;
  int lat_min = 10;
  int lat_max = 10;
  int b_lat_min = 5;
  int b_lat_max = 5;
  bit b_hold = 1'b0;
  bit r_interleave = 1'b0;
  bit [1:0] rd_err_cfg[slice_addr_t];
  bit wr_err_cfg[slice_addr_t];

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic int latency(int lo, int hi);
    return lo + $urandom_range(hi - lo);
  endfunction

  // reference state: memory in the order writes were accepted
  line_t ref_mem[slice_addr_t];
  line_t mem[slice_addr_t];
  slice_addr_t written[$];

  function automatic line_t ref_line(slice_addr_t slice_addr);
    return ref_mem.exists(slice_addr) ? ref_mem[slice_addr] : initial_line(slice_addr);
  endfunction

  function automatic line_t mem_line(slice_addr_t slice_addr);
    return mem.exists(slice_addr) ? mem[slice_addr] : initial_line(slice_addr);
  endfunction

  // request queues toward the dut
  typedef struct {
    int   hid;
    slice_addr_t slice_addr;
    bit   to_buf;
    int   line;
    int   tgt;
    int   txn;
    int   grant;
  } rd_req_t;

  typedef struct {
    int   hid;
    slice_addr_t slice_addr;
    int   line;
    bit   release_line;
  } wr_req_t;

  rd_req_t rd_q [$];
  wr_req_t mem_write_q[$];
  wr_req_t recall_write_q[$];

  // expected state per home id
  typedef struct {
    bit    busy;
    slice_addr_t  slice_addr;
    bit    to_buf;
    int    line;
    int    tgt;
    int    txn;
    int    grant;
    line_t data;
    bit [1:0] errm;
    int    beats;
    longint acc_cycle;
  } rd_exp_t;

  typedef struct {
    bit    busy;
    bit    acc;
    bit    b_seen;
    bit    b_err;
    slice_addr_t  slice_addr;
    int    line;
    bit    release_line;
    line_t data;
  } wr_exp_t;

  rd_exp_t rd_exp[HIDS];
  wr_exp_t wr_exp[HIDS];

  // data buffer model
  line_t db[LINES];
  bit db_busy[LINES];
  int db_reads[LINES];

  // per-line discipline of the requesters: one operation in flight per line
  bit line_busy[slice_addr_t];
  bit rd_issued[HIDS];
  bit wr_issued[HIDS];

  int reads_done = 0;
  int writes_acc = 0;
  int writes_done = 0;
  int str_beats = 0;
  // beats that leave in the cycle after their R beat
  int pass_through_beats = 0;
  bit prev_r_fire = 1'b0;
  logic [`BZ_DATA_W-1:0] prev_r_data;
  logic [`BZ_HID_W-1:0] prev_r_id;
  int r_beats = 0;
  longint first_str = -1;
  longint last_str = -1;
  longint first_ar = -1;
  longint last_ar = -1;
  int ar_count = 0;
  int rready_low = 0;

  // request drivers, change on the falling edge, sample on the rising edge
  always @(negedge clk) begin
    if (rd_q.size() > 0 && (rd_valid || chance(req_rate))) begin
      rd_valid  <= 1'b1;
      rd_hid    <= rd_q[0].hid[`BZ_HID_W-1:0];
      rd_slice_addr    <= rd_q[0].slice_addr;
      rd_to_buffer <= rd_q[0].to_buf;
      rd_line   <= rd_q[0].line[`BZ_DB_W-1:0];
      rd_tgt    <= rd_q[0].tgt[`BZ_AGENT_W-1:0];
      rd_txn    <= rd_q[0].txn[`BZ_TXN_W-1:0];
      rd_grant  <= rd_q[0].grant[`BZ_GRANT_W-1:0];
    end else begin
      rd_valid <= 1'b0;
    end
    if (mem_write_q.size() > 0 && (mem_write_valid || chance(req_rate))) begin
      mem_write_valid   <= 1'b1;
      mem_write_hid     <= mem_write_q[0].hid[`BZ_HID_W-1:0];
      mem_write_slice_addr     <= mem_write_q[0].slice_addr;
      mem_write_line    <= mem_write_q[0].line[`BZ_DB_W-1:0];
      mem_write_release <= mem_write_q[0].release_line;
    end else begin
      mem_write_valid <= 1'b0;
    end
    if (recall_write_q.size() > 0 && (recall_write_valid || chance(req_rate))) begin
      recall_write_valid   <= 1'b1;
      recall_write_hid     <= recall_write_q[0].hid[`BZ_HID_W-1:0];
      recall_write_slice_addr     <= recall_write_q[0].slice_addr;
      recall_write_line    <= recall_write_q[0].line[`BZ_DB_W-1:0];
      recall_write_release <= recall_write_q[0].release_line;
    end else begin
      recall_write_valid <= 1'b0;
    end
  end

  function automatic void write_taken(wr_req_t w);
    if (wr_exp[w.hid].busy) fail($sformatf("write hid %0d issued twice", w.hid));
    wr_exp[w.hid].busy = 1'b1;
    wr_exp[w.hid].acc = 1'b0;
    wr_exp[w.hid].b_seen = 1'b0;
    wr_exp[w.hid].slice_addr = w.slice_addr;
    wr_exp[w.hid].line = w.line;
    wr_exp[w.hid].release_line = w.release_line;
    wr_exp[w.hid].data = db[w.line];
  endfunction

  always @(posedge clk) begin
    if (rst_n && rd_valid && rd_ready) begin
      automatic rd_req_t r = rd_q.pop_front();
      if (debug) $display("[%0d] rd take hid %0d", cycle, r.hid);
      if (rd_exp[r.hid].busy) fail($sformatf("read hid %0d issued twice", r.hid));
      rd_exp[r.hid].busy = 1'b1;
      rd_exp[r.hid].slice_addr = r.slice_addr;
      rd_exp[r.hid].to_buf = r.to_buf;
      rd_exp[r.hid].line = r.line;
      rd_exp[r.hid].tgt = r.tgt;
      rd_exp[r.hid].txn = r.txn;
      rd_exp[r.hid].grant = r.grant;
      rd_exp[r.hid].data = ref_line(r.slice_addr);
      rd_exp[r.hid].errm = rd_err_cfg.exists(r.slice_addr) ? rd_err_cfg[r.slice_addr] : 2'b00;
      rd_exp[r.hid].beats = 0;
      rd_exp[r.hid].acc_cycle = cycle;
    end
    if (rst_n && mem_write_valid && mem_write_ready) write_taken(mem_write_q.pop_front());
    if (rst_n && recall_write_valid && recall_write_ready) write_taken(recall_write_q.pop_front());
  end

  // axi slave: out-of-order reads and writes, write visible at its b
  typedef struct {
    int    id;
    slice_addr_t  slice_addr;
    longint ready;
    line_t data;
    bit [1:0] errm;
    int    beat;
  } rjob_t;

  typedef struct {
    int    id;
    slice_addr_t  slice_addr;
    line_t data;
    logic [63:0] strb;
    int    beats;
    longint ready;
  } wjob_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    bit           last;
  } wbeat_t;

  rjob_t r_wait[$];
  rjob_t r_active[$];
  wjob_t aw_q[$];
  wjob_t b_q[$];
  wbeat_t w_beats[$];
  int w_out[slice_addr_t];
  int r_sel = -1;
  int b_sel = -1;

  function automatic slice_addr_t slice_addr_of(logic [`BZ_PA_W-1:0] addr);
    logic [`BZ_LA_W-1:0] la = addr[`BZ_PA_W-1:`BZ_OFF_W];
    if (addr[`BZ_OFF_W-1:0] != '0) fail("address not line aligned");
    if (slice_of(la) != slice_id) fail($sformatf("address %h does not hash to the slice", addr));
    return la[`BZ_LA_W-1:4];
  endfunction

  // address and data handshakes
  always @(posedge clk) begin
    if (rst_n && m_axi_arvalid && m_axi_arready) begin
      rjob_t j;
      j.id  = int'(m_axi_arid);
      j.slice_addr = slice_addr_of(m_axi_araddr);
      if (m_axi_arlen != 8'd1 || m_axi_arsize != 3'd5 || m_axi_arburst != 2'b01)
        fail("AR burst shape");
      if (w_out.exists(j.slice_addr) && w_out[j.slice_addr] > 0)
        fail($sformatf("AR id %0d to line %h with a write outstanding", j.id, j.slice_addr));
      j.data  = mem_line(j.slice_addr);
      j.errm  = rd_err_cfg.exists(j.slice_addr) ? rd_err_cfg[j.slice_addr] : 2'b00;
      j.ready = cycle + longint'(latency(lat_min, lat_max));
      j.beat  = 0;
      r_wait.push_back(j);
      ar_count++;
      if (first_ar < 0) first_ar = cycle;
      last_ar = cycle;
    end
    if (rst_n && m_axi_awvalid && m_axi_awready) begin
      wjob_t j;
      j.id  = int'(m_axi_awid);
      j.slice_addr = slice_addr_of(m_axi_awaddr);
      if (m_axi_awlen != 8'd1 || m_axi_awsize != 3'd5 || m_axi_awburst != 2'b01)
        fail("AW burst shape");
      if (w_out.exists(j.slice_addr) && w_out[j.slice_addr] > 0)
        fail($sformatf("AW id %0d to line %h with a write outstanding", j.id, j.slice_addr));
      w_out[j.slice_addr] = w_out.exists(j.slice_addr) ? w_out[j.slice_addr] + 1 : 1;
      j.beats = 0;
      j.data = '0;
      j.strb = '0;
      aw_q.push_back(j);
      begin
        automatic int outstanding = 0;
        foreach (w_out[s]) outstanding += w_out[s];
        if (outstanding > TABLE_N) fail("more than 16 writes outstanding");
      end
    end
    if (rst_n && m_axi_wvalid && m_axi_wready) begin
      wbeat_t b;
      b.data = m_axi_wdata;
      b.strb = m_axi_wstrb;
      b.last = m_axi_wlast;
      w_beats.push_back(b);
    end
    while (aw_q.size() > 0 && w_beats.size() > 0) begin
      automatic wbeat_t b = w_beats.pop_front();
      if (b.last != (aw_q[0].beats == 1)) fail("WLAST on the wrong beat");
      aw_q[0].data[aw_q[0].beats*256+:256] = b.data;
      aw_q[0].strb[aw_q[0].beats*32+:32]   = b.strb;
      aw_q[0].beats++;
      if (aw_q[0].beats == 2) begin
        automatic wjob_t j = aw_q.pop_front();
        j.ready = cycle + longint'(latency(b_lat_min, b_lat_max));
        b_q.push_back(j);
      end
    end
    if (rst_n && m_axi_rvalid && m_axi_rready) begin
      r_beats++;
      r_active[r_sel].beat++;
      if (r_active[r_sel].beat == 2) r_active.delete(r_sel);
      r_sel = -1;
    end
    if (rst_n && m_axi_bvalid && m_axi_bready) begin
      automatic wjob_t j = b_q[b_sel];
      automatic line_t old = mem_line(j.slice_addr);
      for (int k = 0; k < 64; k++) if (j.strb[k]) old[k*8+:8] = j.data[k*8+:8];
      mem[j.slice_addr] = old;
      w_out[j.slice_addr]--;
      if (!wr_exp[j.id].busy) fail($sformatf("B for id %0d without a write", j.id));
      wr_exp[j.id].b_seen = 1'b1;
      wr_exp[j.id].b_err  = wr_err_cfg.exists(j.slice_addr);
      b_q.delete(b_sel);
      b_sel = -1;
    end
    if (rst_n && !m_axi_rready) rready_low++;
  end

  // slave outputs
  always @(negedge clk) begin
    m_axi_arready <= chance(ar_rate);
    m_axi_awready <= chance(aw_rate);
    m_axi_wready  <= chance(w_rate);

    // r: hold a presented beat, else pick a burst to continue or start
    if (r_sel < 0) begin
      automatic int pick = -1;
      for (int k = 0; k < r_active.size(); k++) begin
        if (pick < 0) pick = k;
      end
      if ((pick < 0 || r_interleave && chance(30)) && chance(r_rate)) begin
        automatic int ready_n = 0;
        foreach (r_wait[k]) if (r_wait[k].ready <= cycle) ready_n++;
        if (ready_n > 0) begin
          automatic int nth = $urandom_range(ready_n - 1);
          foreach (r_wait[k]) begin
            if (r_wait[k].ready <= cycle) begin
              if (nth == 0) begin
                r_active.push_back(r_wait[k]);
                r_wait.delete(k);
                pick = r_active.size() - 1;
                break;
              end
              nth--;
            end
          end
        end
      end
      if (pick >= 0 && (r_rate == 100 || chance(r_rate))) r_sel = pick;
    end
    if (r_sel >= 0) begin
      automatic rjob_t j = r_active[r_sel];
      m_axi_rvalid <= 1'b1;
      m_axi_rid    <= j.id[`BZ_HID_W-1:0];
      m_axi_rdata  <= j.data[j.beat*256+:256];
      m_axi_rresp  <= j.errm[j.beat] ? 2'b10 : 2'b00;
      m_axi_rlast  <= (j.beat == 1);
    end else begin
      m_axi_rvalid <= 1'b0;
    end

    // b: any ready response, in any order
    if (b_sel < 0 && !b_hold && chance(b_rate)) begin
      automatic int ready_n = 0;
      foreach (b_q[k]) if (b_q[k].ready <= cycle) ready_n++;
      if (ready_n > 0) begin
        automatic int nth = $urandom_range(ready_n - 1);
        foreach (b_q[k]) begin
          if (b_q[k].ready <= cycle) begin
            if (nth == 0) begin
              b_sel = k;
              break;
            end
            nth--;
          end
        end
      end
    end
    if (b_sel >= 0) begin
      m_axi_bvalid <= 1'b1;
      m_axi_bid    <= b_q[b_sel].id[`BZ_HID_W-1:0];
      m_axi_bresp  <= wr_err_cfg.exists(b_q[b_sel].slice_addr) ? 2'b10 : 2'b00;
    end else begin
      m_axi_bvalid <= 1'b0;
    end
  end

  // data buffer model: reads answer one cycle later, fills land in lines
  bit buffer_read_pending = 1'b0;
  int buffer_read_pending_line;
  int buffer_read_pending_beat;

  always @(posedge clk) begin
    if (rst_n && buffer_read_valid && buffer_read_ready) begin
      automatic int l = int'(buffer_read_line);
      if (!db_busy[l]) fail($sformatf("write-out read of free line %0d", l));
      if (buffer_read_release && !buffer_read_beat) fail("release on beat 0");
      if (buffer_read_release) db_reads[l] = -1;
      else if (db_reads[l] >= 0) db_reads[l]++;
      buffer_read_pending = 1'b1;
      buffer_read_pending_line = l;
      buffer_read_pending_beat = int'(buffer_read_beat);
    end else begin
      buffer_read_pending = 1'b0;
    end
    if (rst_n && buffer_write_valid && buffer_write_ready) begin
      automatic int l = int'(buffer_write_line);
      automatic int h = -1;
      for (int k = 0; k < HIDS; k++)
      if (rd_exp[k].busy && rd_exp[k].to_buf && rd_exp[k].line == l) h = k;
      if (h < 0) begin
        fail($sformatf("fill of line %0d that no read expects", l));
      end else begin
        automatic bit exp_err = rd_exp[h].errm[0] || (buffer_write_beat && rd_exp[h].errm[1]);
        if (int'(buffer_write_beat) != rd_exp[h].beats) fail($sformatf("fill beat order, hid %0d", h));
        if (buffer_write_data != rd_exp[h].data[buffer_write_beat*256+:256]) fail($sformatf("fill data, hid %0d", h));
        if (buffer_write_err != exp_err) fail($sformatf("fill err, hid %0d", h));
        db[l][buffer_write_beat*256+:256] = buffer_write_data;
        rd_exp[h].beats++;
      end
    end
  end

  always @(negedge clk) begin
    buffer_read_ready  <= chance(buffer_read_rate);
    buffer_write_ready  <= chance(buffer_write_rate);
    stream_ready <= chance(str_rate);
    if (buffer_read_pending) begin
      buffer_read_rvalid <= 1'b1;
      buffer_read_data   <= db[buffer_read_pending_line][buffer_read_pending_beat*256+:256];
      buffer_read_strb   <= '1;
    end else begin
      buffer_read_rvalid <= 1'b0;
      buffer_read_data   <= `BZ_DATA_W'(random_line());
    end
  end

  // egress sink and completion checks
  always @(posedge clk) begin
    if (rst_n && stream_valid && stream_ready) begin
      automatic int h = int'(stream_flit[`BZ_DAT_HID]);
      str_beats++;
      if (first_str < 0) first_str = cycle;
      last_str = cycle;
      if (prev_r_fire && stream_flit[`BZ_DAT_DATA] == prev_r_data && int'(prev_r_id) == h)
        pass_through_beats++;
      if (h >= HIDS || !rd_exp[h].busy || rd_exp[h].to_buf) begin
        fail($sformatf("CompData for hid %0d that expects none", h));
      end else begin
        automatic int b = rd_exp[h].beats;
        automatic bit exp_err = rd_exp[h].errm[0] || (b == 1 && rd_exp[h].errm[1]);
        if (stream_flit[`BZ_DAT_OP] != `BZ_DAT_COMP_DATA) fail("stream opcode");
        if (int'(stream_flit[`BZ_DAT_NODE]) != rd_exp[h].tgt) fail($sformatf("node, hid %0d", h));
        if (int'(stream_flit[`BZ_DAT_TXN]) != rd_exp[h].txn) fail($sformatf("txn, hid %0d", h));
        if (int'(stream_flit[`BZ_DAT_STATE]) != rd_exp[h].grant) fail($sformatf("state, hid %0d", h));
        if (int'(stream_flit[`BZ_DAT_BEAT]) != b) fail($sformatf("beat order, hid %0d", h));
        if (int'(stream_flit[`BZ_DAT_LAST]) != b) fail($sformatf("last, hid %0d", h));
        if (stream_flit[`BZ_DAT_ERR] != exp_err) fail($sformatf("err, hid %0d beat %0d", h, b));
        if (stream_flit[`BZ_DAT_DATA] != rd_exp[h].data[b*256+:256])
          fail($sformatf("data, hid %0d beat %0d", h, b));
        rd_exp[h].beats++;
      end
    end

    prev_r_fire = rst_n && m_axi_rvalid && m_axi_rready;
    prev_r_data = m_axi_rdata;
    prev_r_id   = m_axi_rid;

    if (rst_n && rd_err_valid && !rd_done_valid) fail("read error pulse without read done");
    if (rst_n && wr_err_valid && !wr_done_valid) fail("write error pulse without write done");

    if (rst_n && rd_done_valid) begin
      automatic int h = int'(rd_done_hid);
      if (debug) $display("[%0d] rd done hid %0d", cycle, h);
      if (h >= HIDS || !rd_exp[h].busy) begin
        fail($sformatf("read done for idle hid %0d", h));
      end else begin
        if (rd_exp[h].beats != 2) fail($sformatf("read done before both beats, hid %0d", h));
        if (rd_done_err != (rd_exp[h].errm != 2'b00)) fail($sformatf("read done err, hid %0d", h));
        if (rd_err_valid != (rd_exp[h].errm != 2'b00)) fail($sformatf("read error pulse, hid %0d", h));
        if (rd_done_la[`BZ_LA_W-1-:`BZ_SLICE_ADDR_W] != rd_exp[h].slice_addr || slice_of(rd_done_la) != slice_id)
          fail($sformatf("read done line address %h, hid %0d", rd_done_la, h));
        if (rd_exp[h].to_buf) db_busy[rd_exp[h].line] = 1'b0;
        rd_exp[h].busy = 1'b0;
        rd_issued[h]   = 1'b0;
        line_busy.delete(rd_exp[h].slice_addr);
        reads_done++;
      end
    end

    // a released line is accepted at issue, a kept line once both halves have been read
    if (rst_n && wr_accept_valid) begin
      automatic int h = int'(wr_accept_hid);
      if (h >= HIDS || !wr_exp[h].busy || wr_exp[h].acc || !wr_exp[h].release_line) begin
        fail($sformatf("write accept for hid %0d", h));
      end else begin
        accept_write(h);
      end
    end

    if (rst_n && wr_read_valid) begin
      automatic int h = int'(wr_read_hid);
      if (h >= HIDS || !wr_exp[h].busy || wr_exp[h].acc || wr_exp[h].release_line) begin
        fail($sformatf("kept-line write accept for hid %0d", h));
      end else begin
        if (db_reads[wr_exp[h].line] != 2)
          fail($sformatf("kept-line write of hid %0d accepted after %0d reads of line %0d", h,
                         db_reads[wr_exp[h].line], wr_exp[h].line));
        accept_write(h);
      end
    end

    if (rst_n && wr_done_valid) begin
      automatic int h = int'(wr_done_hid);
      if (h >= HIDS || !wr_exp[h].busy || !wr_exp[h].acc || !wr_exp[h].b_seen) begin
        fail($sformatf("write done for hid %0d", h));
      end else begin
        if (wr_done_err != wr_exp[h].b_err) fail($sformatf("write done err, hid %0d", h));
        if (wr_err_valid != wr_exp[h].b_err) fail($sformatf("write error pulse, hid %0d", h));
        if (wr_done_la[`BZ_LA_W-1-:`BZ_SLICE_ADDR_W] != wr_exp[h].slice_addr || slice_of(wr_done_la) != slice_id)
          fail($sformatf("write done line address %h, hid %0d", wr_done_la, h));
        if (wr_exp[h].release_line && db_reads[wr_exp[h].line] != -1)
          fail($sformatf("line %0d of hid %0d never released", wr_exp[h].line, h));
        db_busy[wr_exp[h].line] = 1'b0;
        db_reads[wr_exp[h].line] = 0;
        wr_exp[h].busy = 1'b0;
        wr_issued[h] = 1'b0;
        writes_done++;
      end
    end
  end

  // requester helpers
  function automatic void accept_write(int h);
    wr_exp[h].acc = 1'b1;
    ref_mem[wr_exp[h].slice_addr] = wr_exp[h].data;
    written.push_back(wr_exp[h].slice_addr);
    line_busy.delete(wr_exp[h].slice_addr);
    writes_acc++;
  endfunction

  function automatic int free_db_line();
    int cand[$];
    for (int l = 0; l < LINES; l++) if (!db_busy[l]) cand.push_back(l);
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  function automatic int recall_hid(int idx);
    return `BZ_TRK_N + idx;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic issue_read(int hid, slice_addr_t slice_addr, bit to_buf);
    rd_req_t r;
    r.hid = hid;
    r.slice_addr = slice_addr;
    r.to_buf = to_buf;
    r.line = 0;
    if (to_buf) begin
      r.line = free_db_line();
      while (r.line < 0) begin
        @(posedge clk);
        r.line = free_db_line();
      end
      db_busy[r.line] = 1'b1;
      db[r.line] = random_line();
    end
    r.tgt = $urandom_range(`BZ_AGENTS - 1);
    r.txn = $urandom_range(15);
    r.grant = $urandom_range(3);
    line_busy[slice_addr] = 1'b1;
    rd_issued[hid] = 1'b1;
    rd_q.push_back(r);
  endtask

  task automatic issue_write(int hid, slice_addr_t slice_addr, bit release_line, bit recall);
    wr_req_t w;
    w.hid = hid;
    w.slice_addr = slice_addr;
    w.release_line = release_line;
    w.line = free_db_line();
    while (w.line < 0) begin
      @(posedge clk);
      w.line = free_db_line();
    end
    db_busy[w.line] = 1'b1;
    db_reads[w.line] = 0;
    db[w.line] = random_line();
    line_busy[slice_addr] = 1'b1;
    wr_issued[hid] = 1'b1;
    if (recall) recall_write_q.push_back(w);
    else mem_write_q.push_back(w);
  endtask

  function automatic bit idle();
    if (rd_q.size() != 0 || mem_write_q.size() != 0 || recall_write_q.size() != 0) return 1'b0;
    for (int h = 0; h < HIDS; h++) if (rd_exp[h].busy || wr_exp[h].busy) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_idle(int limit);
    int n = 0;
    while (!idle() && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (!idle()) fail("time-out waiting for outstanding reads and writes");
  endtask

  task automatic wait_hid_read(int hid);
    int n = 0;
    while (rd_issued[hid] && n < TIMEOUT) begin
      @(posedge clk);
      n++;
    end
  endtask

  task automatic wait_acc(int hid);
    int n = 0;
    while (!(wr_exp[hid].busy && wr_exp[hid].acc) && n < TIMEOUT) begin
      @(posedge clk);
      n++;
    end
  endtask

  function automatic void check_memory();
    foreach (written[k]) begin
      if (mem_line(written[k]) != ref_line(written[k]))
        fail($sformatf("memory line %h differs from the last accepted write", written[k]));
    end
  endfunction

  function automatic slice_addr_t rand_slice_addr(int range);
    slice_addr_t s;
    s = slice_addr_t'({$urandom, $urandom});
    if (range > 0) s = slice_addr_t'($urandom_range(range - 1)) + slice_addr_t'(36'h123_4560);
    return s;
  endfunction

  function automatic void set_rates(int pct);
    ar_rate  = pct;
    r_rate   = pct;
    aw_rate  = pct;
    w_rate   = pct;
    b_rate   = pct;
    str_rate = pct;
    buffer_write_rate  = pct;
    buffer_read_rate  = pct;
    req_rate = pct;
  endfunction

  // tests
  int passed = 0;
  int failed = 0;

  task automatic report(string name, int err_before);
    if (errors == err_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - err_before);
    end
  endtask

  task automatic t_read_basic();
    for (int k = 0; k < 8; k++) issue_read(k, rand_slice_addr(0), 1'b0);
    wait_idle(TIMEOUT);
    if (reads_done != 8) fail($sformatf("%0d of 8 reads done", reads_done));
  endtask

  task automatic t_latency();
    longint acc;
    longint ar;
    wait_cycles(4);
    issue_read(3, rand_slice_addr(0), 1'b0);
    while (!(rd_valid && rd_ready)) @(posedge clk);
    acc = cycle;
    while (!m_axi_arvalid) @(posedge clk);
    ar = cycle;
    if (ar - acc != 1)
      fail($sformatf("AR valid %0d cycles after the read was taken, expected 1", ar - acc));
    wait_idle(TIMEOUT);
  endtask

  task automatic t_read_to_buf();
    set_rates(70);
    for (int k = 0; k < 12; k++) issue_read(k, rand_slice_addr(0), 1'b1);
    wait_idle(TIMEOUT);
    set_rates(100);
  endtask

  task automatic t_write_basic();
    set_rates(70);
    for (int k = 0; k < 6; k++) issue_write(k, rand_slice_addr(0), k[0], 1'b0);
    for (int k = 0; k < 6; k++) issue_write(recall_hid(k), rand_slice_addr(0), 1'b1, 1'b1);
    wait_idle(TIMEOUT);
    check_memory();
    set_rates(100);
  endtask

  // with the buffer read port held, a kept-line write enters the table but is not accepted
  task automatic t_kept_accept();
    set_rates(100);
    buffer_read_rate = 0;
    issue_write(3, rand_slice_addr(0), 1'b0, 1'b0);
    issue_write(4, rand_slice_addr(0), 1'b1, 1'b0);
    wait_cycles(40);
    if (!wr_exp[4].acc) fail("released-line write not accepted at issue");
    if (wr_exp[3].acc) fail("kept-line write accepted before its line was read");
    buffer_read_rate = 100;
    wait_idle(TIMEOUT);
    check_memory();
  endtask

  task automatic t_raw();
    slice_addr_t   s = rand_slice_addr(0);
    longint b_cycle;
    b_lat_min = 120;
    b_lat_max = 120;
    issue_write(5, s, 1'b1, 1'b0);
    wait_acc(5);
    issue_read(6, s, 1'b0);
    issue_read(7, rand_slice_addr(0), 1'b0);
    wait_hid_read(6);
    if (!wr_exp[5].b_seen && wr_exp[5].busy) fail("read finished before the write response");
    wait_idle(TIMEOUT);
    b_lat_min = 5;
    b_lat_max = 5;
  endtask

  task automatic t_pass();
    slice_addr_t s = rand_slice_addr(0);
    slice_addr_t o = rand_slice_addr(0);
    while (o == s) o = rand_slice_addr(0);
    b_lat_min = 120;
    b_lat_max = 120;
    issue_write(5, s, 1'b1, 1'b0);
    wait_acc(5);
    issue_read(6, s, 1'b0);
    issue_read(7, o, 1'b0);
    issue_read(8, s, 1'b0);
    wait_hid_read(7);
    if (wr_exp[5].b_seen || !wr_exp[5].busy) fail("read to another line waited for the write");
    if (!rd_issued[6] || !rd_issued[8]) fail("same-line read finished before the write response");
    wait_hid_read(6);
    if (rd_issued[7]) fail("read to another line still outstanding");
    wait_idle(TIMEOUT);
    b_lat_min = 5;
    b_lat_max = 5;
  endtask

  // two reads held by same-line writes must not hold a read of a third line
  task automatic t_two_parked();
    slice_addr_t s1 = rand_slice_addr(0);
    slice_addr_t s2 = rand_slice_addr(0);
    slice_addr_t o = rand_slice_addr(0);
    while (s2 == s1) s2 = rand_slice_addr(0);
    while (o == s1 || o == s2) o = rand_slice_addr(0);
    b_lat_min = 150;
    b_lat_max = 150;
    issue_write(5, s1, 1'b1, 1'b0);
    issue_write(recall_hid(1), s2, 1'b1, 1'b1);
    wait_acc(5);
    wait_acc(recall_hid(1));
    issue_read(6, s1, 1'b0);
    issue_read(7, s2, 1'b1);
    issue_read(8, o, 1'b0);
    wait_hid_read(8);
    if (wr_exp[5].b_seen || !wr_exp[5].busy || wr_exp[recall_hid(1)].b_seen)
      fail("read to a third line waited for a write response");
    if (!rd_issued[6] || !rd_issued[7]) fail("same-line read finished before the write response");
    wait_idle(TIMEOUT);
    b_lat_min = 5;
    b_lat_max = 5;
  endtask

  task automatic t_waw();
    slice_addr_t s = rand_slice_addr(0);
    b_lat_min = 60;
    b_lat_max = 60;
    issue_write(8, s, 1'b1, 1'b0);
    wait_acc(8);
    issue_write(recall_hid(2), s, 1'b1, 1'b1);
    wait_acc(recall_hid(2));
    issue_write(9, s, 1'b0, 1'b0);
    wait_idle(TIMEOUT);
    check_memory();
    b_lat_min = 5;
    b_lat_max = 5;
  endtask

  task automatic t_table_full();
    int acc_before = writes_acc;
    b_hold = 1'b1;
    for (int k = 0; k < 20; k++) issue_write(k + 10, rand_slice_addr(0), 1'b1, 1'b0);
    wait_cycles(300);
    if (writes_acc - acc_before != TABLE_N)
      fail($sformatf(
           "%0d writes accepted with every response held, expected %0d",
           writes_acc - acc_before,
           TABLE_N
           ));
    b_hold = 1'b0;
    wait_idle(TIMEOUT);
    if (writes_acc - acc_before != 20) fail("not every write accepted after the responses");
    check_memory();
  endtask

  task automatic t_out_of_order();
    lat_min   = 5;
    lat_max   = 90;
    b_lat_min = 1;
    b_lat_max = 60;
    set_rates(80);
    r_interleave = 1'b1;
    for (int k = 0; k < 48; k++) issue_read(k, rand_slice_addr(0), k % 5 == 0);
    wait_idle(TIMEOUT);
    r_interleave = 1'b0;
    set_rates(100);
    lat_min   = 10;
    lat_max   = 10;
    b_lat_min = 5;
    b_lat_max = 5;
  endtask

  task automatic t_throughput();
    int beats_before = str_beats;
    int pass_before = pass_through_beats;
    int rbeats_before = r_beats;
    int low_before;
    int n = `BZ_TRK_N;
    lat_min   = 100;
    lat_max   = 100;
    first_str = -1;
    first_ar  = -1;
    ar_count  = 0;
    wait_cycles(2);
    low_before = rready_low;
    for (int k = 0; k < n; k++) issue_read(k, rand_slice_addr(0), 1'b0);
    wait_idle(TIMEOUT);
    if (last_ar - first_ar + 1 != longint'(n))
      fail($sformatf("%0d AR in %0d cycles", n, last_ar - first_ar + 1));
    if (last_str - first_str + 1 != 2 * n)
      fail($sformatf("%0d data beats in %0d cycles", 2 * n, last_str - first_str + 1));
    if (pass_through_beats - pass_before != 2 * n)
      fail($sformatf(
           "%0d of %0d beats left in the cycle after their R beat",
           pass_through_beats - pass_before,
           2 * n
           ));
    if (rready_low != low_before) fail("RREADY dropped with the egress always ready");
    $display(
        "  throughput: %0d reads, AR span %0d, data span %0d cycles, %0d beats one cycle after R",
        n, last_ar - first_ar + 1, last_str - first_str + 1, pass_through_beats - pass_before);
    lat_min = 10;
    lat_max = 10;
  endtask

  task automatic t_errors();
    slice_addr_t s0 = rand_slice_addr(0);
    slice_addr_t s1 = rand_slice_addr(0);
    slice_addr_t s2 = rand_slice_addr(0);
    slice_addr_t s3 = rand_slice_addr(0);
    rd_err_cfg[s0] = 2'b01;
    rd_err_cfg[s1] = 2'b10;
    rd_err_cfg[s2] = 2'b10;
    wr_err_cfg[s3] = 1'b1;
    issue_read(20, s0, 1'b0);
    issue_read(21, s1, 1'b0);
    issue_read(22, s2, 1'b1);
    issue_write(23, s3, 1'b1, 1'b0);
    wait_idle(TIMEOUT);
    rd_err_cfg.delete();
    wr_err_cfg.delete();
  endtask

  task automatic t_random();
    int ops = 1500;
    set_rates(75);
    lat_min = 2;
    lat_max = 60;
    b_lat_min = 1;
    b_lat_max = 40;
    r_interleave = 1'b1;
    for (int k = 0; k < ops; k++) begin
      int   kind = $urandom_range(9);
      int   hid;
      slice_addr_t s;
      int   tries = 0;
      // pick a line with nothing in flight from a small pool to force collisions
      do begin
        s = rand_slice_addr(24);
        tries++;
        if (tries > 50) begin
          @(posedge clk);
          tries = 0;
        end
      end while (line_busy.exists(
          s
      ));
      if (kind < 5) begin
        do begin
          hid = $urandom_range(`BZ_TRK_N - 1);
          if (rd_issued[hid]) @(posedge clk);
        end while (rd_issued[hid]);
        if ($urandom_range(9) == 0) rd_err_cfg[s] = 2'($urandom_range(1, 3));
        else rd_err_cfg.delete(s);
        issue_read(hid, s, $urandom_range(3) == 0);
      end else begin
        bit recall = (kind >= 8);
        do begin
          hid = recall ? recall_hid($urandom_range(`BZ_RECALL_N - 1)) : $urandom_range(`BZ_TRK_N - 1);
          if (wr_issued[hid]) @(posedge clk);
        end while (wr_issued[hid]);
        if ($urandom_range(19) == 0) wr_err_cfg[s] = 1'b1;
        else wr_err_cfg.delete(s);
        issue_write(hid, s, 1'($urandom_range(1)), recall);
      end
      if ($urandom_range(3) == 0) @(posedge clk);
    end
    wait_idle(TIMEOUT);
    check_memory();
    r_interleave = 1'b0;
    rd_err_cfg.delete();
    wr_err_cfg.delete();
    set_rates(100);
  endtask

  initial begin
    int e;
    void'($urandom(32'd20261220));
    for (int l = 0; l < LINES; l++) begin
      db_busy[l]  = 1'b0;
      db_reads[l] = 0;
    end
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    e = errors;
    t_read_basic();
    report("read_basic: streamed reads, CompData fields", e);
    e = errors;
    t_latency();
    report("latency: read taken in cycle 4, AR valid in cycle 5", e);
    e = errors;
    t_read_to_buf();
    report("read_to_buf: reads into data-buffer lines", e);
    e = errors;
    t_write_basic();
    report("write_basic: tracker and recall writes, releases", e);
    e = errors;
    t_kept_accept();
    report("kept_accept: a write that keeps its line is accepted after both reads", e);
    e = errors;
    t_raw();
    report("raw: same-line read waits for the write response", e);
    e = errors;
    t_pass();
    report("pass: a read to another line passes a held read", e);
    e = errors;
    t_two_parked();
    report("two_parked: a read passes two reads held by same-line writes", e);
    e = errors;
    t_waw();
    report("waw: same-line writes in acceptance order", e);
    e = errors;
    t_table_full();
    report("table_full: 16 pending writes, the rest wait", e);
    e = errors;
    t_out_of_order();
    report("out_of_order: returns routed by id, interleaved bursts", e);
    e = errors;
    t_throughput();
    report("throughput: back-to-back reads, R beats to the egress one cycle later", e);
    e = errors;
    t_errors();
    report("errors: read and write error responses", e);
    e = errors;
    t_random();
    report("random: mixed traffic, back-pressure, collisions", e);

    $display("  %0d reads, %0d writes, %0d data beats streamed in %0d cycles", reads_done,
             writes_done, str_beats, cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "mem port unit test failed");
    $finish;
  end

  initial begin
    #(100_000_000);
    $display("FAIL global time-out");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "time-out");
  end

endmodule
