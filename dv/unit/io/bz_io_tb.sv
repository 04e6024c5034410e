`include "bz_defs.vh"

module bz_io_tb;

  localparam int MAXT = 8192;
  localparam int TIMEOUT = 200000;
  localparam int IDS = 1 << `BZ_IOID_W;
  localparam int POOL_LINES = `BZ_DB_IO_BASE;
  localparam logic [1:0] FIXED = 2'b00;
  localparam logic [1:0] INCR = 2'b01;
  localparam logic [1:0] WRAP = 2'b10;

  typedef logic [511:0] line_t;
  typedef logic [`BZ_LA_W-1:0] la_t;
  typedef logic [`BZ_SLICE_ADDR_W-1:0] slice_addr_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  logic [`BZ_SLICE_W-1:0] slice_id = 4'h5;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // dut ports
  logic [`BZ_IOID_W-1:0] s_axi_awid = '0;
  logic [`BZ_PA_W-1:0] s_axi_awaddr = '0;
  logic [7:0] s_axi_awlen = '0;
  logic [2:0] s_axi_awsize = '0;
  logic [1:0] s_axi_awburst = '0;
  logic s_axi_awvalid = 1'b0;
  logic s_axi_awready;
  logic [`BZ_DATA_W-1:0] s_axi_wdata = '0;
  logic [`BZ_STRB_W-1:0] s_axi_wstrb = '0;
  logic s_axi_wlast = 1'b0;
  logic s_axi_wvalid = 1'b0;
  logic s_axi_wready;
  logic [`BZ_IOID_W-1:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_bready = 1'b0;
  logic [`BZ_IOID_W-1:0] s_axi_arid = '0;
  logic [`BZ_PA_W-1:0] s_axi_araddr = '0;
  logic [7:0] s_axi_arlen = '0;
  logic [2:0] s_axi_arsize = '0;
  logic [1:0] s_axi_arburst = '0;
  logic s_axi_arvalid = 1'b0;
  logic s_axi_arready;
  logic [`BZ_IOID_W-1:0] s_axi_rid;
  logic [`BZ_DATA_W-1:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;
  logic s_axi_rready = 1'b0;

  logic io_valid;
  logic io_ready = 1'b0;
  logic [`BZ_SLICE_ADDR_W-1:0] io_slice_addr;
  logic [`BZ_PL_W-1:0] io_payload;
  logic io_acquire_valid = 1'b0;
  logic [`BZ_IO_SLOT_W-1:0] io_acquire_slot = '0;
  logic io_commit_valid = 1'b0;
  logic [`BZ_IO_SLOT_W-1:0] io_commit_slot = '0;
  logic io_rdy_valid = 1'b0;
  logic [`BZ_IO_SLOT_W-1:0] io_rdy_slot = '0;
  logic [`BZ_DB_W-1:0] io_rdy_line = '0;
  logic io_rdy_err = 1'b0;
  logic [`BZ_IO_SLOTS-1:0] io_commit_ok;

  logic io_write_valid;
  logic io_write_ready = 1'b0;
  logic [`BZ_DB_W-1:0] io_write_line;
  logic io_write_beat;
  logic [`BZ_DATA_W-1:0] io_write_data;
  logic [`BZ_STRB_W-1:0] io_write_strb;
  logic io_clear_valid;
  logic [`BZ_DB_W-1:0] io_clear_line;
  logic io_read_valid;
  logic io_read_ready = 1'b0;
  logic [`BZ_DB_W-1:0] io_read_line;
  logic io_read_beat;
  logic io_read_rvalid = 1'b0;
  logic [`BZ_DATA_W-1:0] io_read_data = '0;
  logic io_release_valid;
  logic [`BZ_DB_W-1:0] io_release_line;
  logic io_err_valid;
  logic [`BZ_LA_W-1:0] io_err_la;
  logic evt_io_read;
  logic evt_io_write;

  bz_io_port u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .slice_id     (slice_id),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .io_valid     (io_valid),
      .io_ready     (io_ready),
      .io_slice_addr       (io_slice_addr),
      .io_payload   (io_payload),
      .io_acquire_valid (io_acquire_valid),
      .io_acquire_slot  (io_acquire_slot),
      .io_commit_valid (io_commit_valid),
      .io_commit_slot  (io_commit_slot),
      .io_rdy_valid (io_rdy_valid),
      .io_rdy_slot  (io_rdy_slot),
      .io_rdy_line  (io_rdy_line),
      .io_rdy_err   (io_rdy_err),
      .io_commit_ok    (io_commit_ok),
      .io_write_valid    (io_write_valid),
      .io_write_ready    (io_write_ready),
      .io_write_line     (io_write_line),
      .io_write_beat     (io_write_beat),
      .io_write_data     (io_write_data),
      .io_write_strb     (io_write_strb),
      .io_clear_valid  (io_clear_valid),
      .io_clear_line   (io_clear_line),
      .io_read_valid    (io_read_valid),
      .io_read_ready    (io_read_ready),
      .io_read_line     (io_read_line),
      .io_read_beat     (io_read_beat),
      .io_read_rvalid   (io_read_rvalid),
      .io_read_data     (io_read_data),
      .io_release_valid  (io_release_valid),
      .io_release_line   (io_release_line),
      .io_err_valid (io_err_valid),
      .io_err_la    (io_err_la),
      .evt_io_read  (evt_io_read),
      .evt_io_write (evt_io_write)
  );

  // error bookkeeping
  int errors = 0;
  string cur_test = "";
  bit debug = 1'b0;
  initial debug = $test$plusargs("debug");

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("[%0d] ERROR %s: %s", cycle, cur_test, msg);
  endfunction

  // knobs
  int rb_ready_pct = 70;
  int io_write_ready_pct = 70;
  int io_read_ready_pct = 70;
  int bready_pct = 80;
  int rready_pct = 80;
  int aw_gap_pct = 30;
  int w_gap_pct = 20;
  int ar_gap_pct = 30;
  int trk_delay_max = 20;
  bit hold_b = 1'b0;
  bit hold_r = 1'b0;
  bit hold_w = 1'b0;
  int epoch = 0;

  // address helpers, written from the specification
  function automatic logic [3:0] slice_of(la_t la);
    logic [3:0] s = '0;
    for (int g = 0; g < 10; g++) s ^= la[g*4+:4];
    return s;
  endfunction

  function automatic la_t make_la(int n, bit other_slice);
    la_t la;
    la = {$urandom, 8'(n)} ^ {8'(n * 37), 32'h0};
    la[3:0] = 4'h0;
    la[3:0] = slice_of(la) ^ slice_id ^ (other_slice ? 4'h3 : 4'h0);
    return la;
  endfunction

  function automatic line_t init_line(la_t la);
    line_t v;
    for (int w = 0; w < 16; w++) v[w*32+:32] = {la[15:0], 12'h5a0, w[3:0]} ^ la[39:8];
    return v;
  endfunction

  // memory seen by the tracker model, and the expected memory from the axi rules
  line_t mem[la_t];
  line_t exp_mem[la_t];
  bit mem_err_line[la_t];

  function automatic line_t mem_get(la_t la);
    if (!mem.exists(la)) mem[la] = init_line(la);
    return mem[la];
  endfunction

  function automatic line_t exp_get(la_t la);
    if (!exp_mem.exists(la)) exp_mem[la] = init_line(la);
    return exp_mem[la];
  endfunction

  // beat address and byte lanes, AXI4 rules
  function automatic void beat_span(logic [`BZ_PA_W-1:0] start, int size, int len,
                                    logic [1:0] burst, int n, output int off, output int lo,
                                    output int hi);
    longint bytes = 64'd1 << size;
    longint aligned = (longint'(start) / bytes) * bytes;
    longint a;
    if (burst == WRAP) begin
      automatic longint total = bytes * (longint'(len) + 1);
      automatic longint lower = (longint'(start) / total) * total;
      a = longint'(start) + n * bytes;
      if (a >= lower + total) a -= total;
    end else begin
      a = (n == 0) ? longint'(start) : aligned + n * bytes;
    end
    off = int'(a % 64);
    lo  = int'(a % 32);
    hi  = int'(((a / bytes) * bytes) % 32 + bytes - 1);
  endfunction

  function automatic bit burst_err(logic [`BZ_PA_W-1:0] addr, int size, int len, logic [1:0] burst);
    longint bytes;
    longint total;
    if (size > 5) return 1;
    if (burst == FIXED || burst == 2'b11) return 1;
    bytes = 64'd1 << size;
    total = bytes * (longint'(len) + 1);
    if (burst == INCR) begin
      automatic longint first = (longint'(addr) / bytes) * bytes;
      if ((first + total - 1) / 64 != longint'(addr) / 64) return 1;
    end else begin
      if (!(len == 1 || len == 3 || len == 7 || len == 15)) return 1;
      if (longint'(addr) % bytes != 0) return 1;
      if (total > 64) return 1;
    end
    if (slice_of(addr[`BZ_PA_W-1:6]) != slice_id) return 1;
    return 0;
  endfunction

  // transactions
  logic [`BZ_IOID_W-1:0] t_id[MAXT];
  logic [`BZ_PA_W-1:0] t_addr[MAXT];
  logic [7:0] t_len[MAXT];
  logic [2:0] t_size[MAXT];
  logic [1:0] t_burst[MAXT];
  bit t_err[MAXT];
  bit t_write[MAXT];
  line_t t_bytes[MAXT];
  logic [63:0] t_mask[MAXT];
  bit t_acq[MAXT];
  bit t_commit[MAXT];
  bit t_done[MAXT];
  int n_txn = 0;

  typedef struct packed {
    logic [`BZ_DATA_W-1:0] data;
    logic [`BZ_STRB_W-1:0] strb;
    logic last;
  } wbeat_t;

  int aw_q[$];
  wbeat_t w_q[$];
  int ar_q[$];
  int exp_b[IDS][$];
  int exp_r[IDS][$];
  int aw_ord[IDS][$];
  int good_aw[$];
  int slot_uid[`BZ_IO_SLOTS];
  int err_expect = 0;
  int err_seen = 0;
  int aw_count = 0;
  int ar_count = 0;
  int evt_wr_seen = 0;
  int evt_rd_seen = 0;
  int b_count = 0;
  int r_bursts = 0;

  // new write: expected response and bytes from the axi rules
  function automatic int gen_write(logic [`BZ_IOID_W-1:0] id, logic [`BZ_PA_W-1:0] addr, int len,
                                   int size, logic [1:0] burst, int strb_mode);
    int  u = n_txn++;
    la_t la = addr[`BZ_PA_W-1:6];
    t_id[u] = id;
    t_addr[u] = addr;
    t_len[u] = 8'(len);
    t_size[u] = 3'(size);
    t_burst[u] = burst;
    t_write[u] = 1'b1;
    t_err[u] = burst_err(addr, size, len, burst);
    t_bytes[u] = '0;
    t_mask[u] = '0;
    t_acq[u] = 1'b0;
    t_commit[u] = 1'b0;
    t_done[u] = 1'b0;
    for (int n = 0; n <= len; n++) begin
      wbeat_t b;
      int off, lo, hi;
      for (int w = 0; w < 8; w++) b.data[w*32+:32] = $urandom;
      case (strb_mode)
        0: b.strb = '1;
        1: b.strb = {$urandom};
        default: b.strb = ($urandom_range(3) == 0) ? '0 : {$urandom} | {$urandom};
      endcase
      b.last = (n == len);
      w_q.push_back(b);
      if (!t_err[u]) begin
        beat_span(addr, size, len, burst, n, off, lo, hi);
        for (int l = lo; l <= hi; l++) begin
          if (b.strb[l]) begin
            automatic int byte_idx = (off / 32) * 32 + l;
            t_bytes[u][byte_idx*8+:8] = b.data[l*8+:8];
            t_mask[u][byte_idx] = 1'b1;
          end
        end
      end
    end
    if (!t_err[u]) begin
      automatic line_t v = exp_get(la);
      for (int k = 0; k < 64; k++) if (t_mask[u][k]) v[k*8+:8] = t_bytes[u][k*8+:8];
      exp_mem[la] = v;
    end
    aw_q.push_back(u);
    return u;
  endfunction

  function automatic int gen_read(logic [`BZ_IOID_W-1:0] id, logic [`BZ_PA_W-1:0] addr, int len,
                                  int size, logic [1:0] burst);
    int u = n_txn++;
    t_id[u] = id;
    t_addr[u] = addr;
    t_len[u] = 8'(len);
    t_size[u] = 3'(size);
    t_burst[u] = burst;
    t_write[u] = 1'b0;
    t_err[u] = burst_err(addr, size, len, burst);
    t_done[u] = 1'b0;
    ar_q.push_back(u);
    return u;
  endfunction

  // a legal burst of random shape inside one line
  task automatic rand_shape(la_t la, output logic [`BZ_PA_W-1:0] addr, output int len,
                            output int size, output logic [1:0] burst);
    int bytes;
    int off;
    size  = $urandom_range(5);
    bytes = 1 << size;
    if ($urandom_range(3) == 0 && bytes < 64) begin
      automatic int maxl = 64 / bytes;
      int opts[$];
      opts = {};
      if (2 <= maxl) opts.push_back(1);
      if (4 <= maxl) opts.push_back(3);
      if (8 <= maxl) opts.push_back(7);
      if (16 <= maxl) opts.push_back(15);
      len   = opts[$urandom_range(opts.size()-1)];
      burst = WRAP;
      off   = $urandom_range(63 / bytes) * bytes;
    end else begin
      int first;
      burst = INCR;
      off   = $urandom_range(63);
      first = (off / bytes) * bytes;
      len   = $urandom_range((64 - first) / bytes - 1);
    end
    addr = {la, 6'(off)};
  endtask

  // axi master: address and data channels, and the error log and event expectations
  int err_la_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      s_axi_awvalid <= 1'b0;
      s_axi_arvalid <= 1'b0;
    end else begin
      automatic bit aw_load = !s_axi_awvalid || s_axi_awready;
      automatic bit ar_load = !s_axi_arvalid || s_axi_arready;
      automatic bit awe = s_axi_awvalid && s_axi_awready && t_err[aw_q[0]];
      automatic bit are = s_axi_arvalid && s_axi_arready && t_err[ar_q[0]];

      if (io_err_valid) begin
        automatic int k = 0;
        err_seen++;
        while (k < err_la_q.size() && err_la_q[k] != int'(io_err_la[31:0])) k++;
        if (k == err_la_q.size()) fail("io_err_valid with no erroneous burst of that line");
        else repeat (k + 1) void'(err_la_q.pop_front());
      end
      if (evt_io_write) evt_wr_seen++;
      if (evt_io_read) evt_rd_seen++;
      if (awe || are) err_expect++;
      if (awe) err_la_q.push_back(int'(t_addr[aw_q[0]][37:6]));
      if (are) err_la_q.push_back(int'(t_addr[ar_q[0]][37:6]));

      if (s_axi_awvalid && s_axi_awready) begin
        automatic int u = aw_q.pop_front();
        aw_count++;
        if (!t_err[u]) good_aw.push_back(u);
        aw_ord[t_id[u]].push_back(u);
        exp_b[t_id[u]].push_back(u);
        s_axi_awvalid <= 1'b0;
      end
      if (aw_load && aw_q.size() > 0 && $urandom_range(99) >= aw_gap_pct) begin
        automatic int u = aw_q[0];
        s_axi_awvalid <= 1'b1;
        s_axi_awid    <= t_id[u];
        s_axi_awaddr  <= t_addr[u];
        s_axi_awlen   <= t_len[u];
        s_axi_awsize  <= t_size[u];
        s_axi_awburst <= t_burst[u];
      end

      if (s_axi_arvalid && s_axi_arready) begin
        automatic int u = ar_q.pop_front();
        ar_count++;
        exp_r[t_id[u]].push_back(u);
        s_axi_arvalid <= 1'b0;
      end
      if (ar_load && ar_q.size() > 0 && $urandom_range(99) >= ar_gap_pct) begin
        automatic int u = ar_q[0];
        s_axi_arvalid <= 1'b1;
        s_axi_arid    <= t_id[u];
        s_axi_araddr  <= t_addr[u];
        s_axi_arlen   <= t_len[u];
        s_axi_arsize  <= t_size[u];
        s_axi_arburst <= t_burst[u];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s_axi_wvalid <= 1'b0;
    end else begin
      automatic bit load = !s_axi_wvalid || s_axi_wready;
      if (s_axi_wvalid && s_axi_wready) begin
        void'(w_q.pop_front());
        s_axi_wvalid <= 1'b0;
      end
      if (load && !hold_w && w_q.size() > 0 && $urandom_range(99) >= w_gap_pct) begin
        s_axi_wvalid <= 1'b1;
        s_axi_wdata  <= w_q[0].data;
        s_axi_wstrb  <= w_q[0].strb;
        s_axi_wlast  <= w_q[0].last;
      end
    end
  end

  // b responses, in aw order per id
  always @(posedge clk) begin
    if (!rst_n) begin
      s_axi_bready <= 1'b0;
    end else begin
      if (s_axi_bvalid && s_axi_bready) begin
        if (exp_b[s_axi_bid].size() == 0) fail($sformatf("B for id %0d with no write", s_axi_bid));
        else begin
          automatic int u = exp_b[s_axi_bid].pop_front();
          automatic logic [1:0] want = t_err[u] ? `BZ_AXI_RESP_SLVERR : `BZ_AXI_RESP_OKAY;
          if (s_axi_bresp != want)
            fail($sformatf(
                 "B of write %0d id %0d resp %0d, expected %0d", u, s_axi_bid, s_axi_bresp, want));
          if (!t_err[u] && !t_commit[u]) fail($sformatf("B of write %0d before its commit", u));
          t_done[u] = 1'b1;
          b_count++;
        end
      end
      s_axi_bready <= !hold_b && ($urandom_range(99) < bready_pct);
    end
  end

  // r beats, a burst at a time, in ar order per id
  int r_uid = -1;
  int r_beat = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      s_axi_rready <= 1'b0;
      r_uid = -1;
    end else begin
      if (s_axi_rvalid && s_axi_rready) begin
        if (r_uid < 0) begin
          if (exp_r[s_axi_rid].size() == 0) fail($sformatf("R for id %0d with no read", s_axi_rid));
          else begin
            r_uid  = exp_r[s_axi_rid].pop_front();
            r_beat = 0;
          end
        end else if (s_axi_rid != t_id[r_uid]) begin
          fail($sformatf(
               "R id %0d inside the burst of read %0d id %0d", s_axi_rid, r_uid, t_id[r_uid]));
        end
        if (r_uid >= 0) begin
          automatic int  u = r_uid;
          automatic la_t la = t_addr[u][`BZ_PA_W-1:6];
          automatic bit  merr = !t_err[u] && mem_err_line.exists(la);
          if (s_axi_rlast != (r_beat == int'(t_len[u])))
            fail($sformatf("read %0d beat %0d rlast %0d", u, r_beat, s_axi_rlast));
          if (t_err[u] || merr) begin
            if (s_axi_rresp != `BZ_AXI_RESP_SLVERR)
              fail($sformatf("read %0d beat %0d not SLVERR", u, r_beat));
            if (t_err[u] && s_axi_rdata != '0)
              fail($sformatf("read %0d beat %0d SLVERR data not zero", u, r_beat));
          end else begin
            int off, lo, hi;
            automatic line_t v = exp_get(la);
            if (s_axi_rresp != `BZ_AXI_RESP_OKAY)
              fail($sformatf("read %0d beat %0d not OKAY", u, r_beat));
            beat_span(t_addr[u], int'(t_size[u]), int'(t_len[u]), t_burst[u], r_beat, off, lo, hi);
            for (int l = lo; l <= hi; l++) begin
              if (s_axi_rdata[l*8+:8] != v[((off/32)*32+l)*8+:8])
                fail($sformatf(
                     "read %0d beat %0d lane %0d data %h, expected %h",
                     u,
                     r_beat,
                     l,
                     s_axi_rdata[l*8+:8],
                     v[((off/32)*32+l)*8+:8]
                     ));
            end
          end
          r_beat++;
          if (s_axi_rlast) begin
            t_done[u] = 1'b1;
            r_bursts++;
            r_uid = -1;
          end
        end
      end
      s_axi_rready <= !hold_r && ($urandom_range(99) < rready_pct);
    end
  end

  // data buffer model
  line_t db_data[`BZ_DB_N];
  logic [63:0] db_mask[`BZ_DB_N];
  bit db_held[`BZ_DB_N];

  always @(posedge clk) begin
    if (!rst_n) begin
      io_write_ready  <= 1'b0;
      io_read_ready  <= 1'b0;
      io_read_rvalid <= 1'b0;
      for (int l = 0; l < `BZ_DB_N; l++) begin
        db_held[l] = 1'b0;
        db_mask[l] = '0;
      end
    end else begin
      io_read_rvalid <= 1'b0;
      if (io_clear_valid) begin
        if (io_clear_line < `BZ_DB_IO_BASE) fail($sformatf("io_clear of pool line %0d", io_clear_line));
        db_mask[io_clear_line] = '0;
        if (good_aw.size() == 0) fail("io_clear without an accepted write");
        else slot_uid[io_clear_line-`BZ_DB_IO_BASE] = good_aw.pop_front();
      end
      if (io_write_valid && io_write_ready) begin
        if (io_write_line < `BZ_DB_IO_BASE) fail($sformatf("io_write into pool line %0d", io_write_line));
        for (int l = 0; l < 32; l++) begin
          if (io_write_strb[l]) begin
            db_data[io_write_line][(io_write_beat*32+l)*8+:8] = io_write_data[l*8+:8];
            db_mask[io_write_line][io_write_beat*32+l] = 1'b1;
          end
        end
      end
      if (io_read_valid && io_read_ready) begin
        if (!db_held[io_read_line]) fail($sformatf("io_read of line %0d not handed to the port", io_read_line));
        io_read_rvalid <= 1'b1;
        io_read_data   <= db_data[io_read_line][io_read_beat*256+:256];
      end
      if (debug && io_release_valid) $display("[%0d] io_release %0d", cycle, io_release_line);
      if (debug && io_rdy_valid)
        $display("[%0d] io_rdy slot %0d line %0d", cycle, io_rdy_slot, io_rdy_line);
      if (io_release_valid) begin
        if (!db_held[io_release_line])
          fail($sformatf("io_release of line %0d not handed to the port", io_release_line));
        db_held[io_release_line] = 1'b0;
      end
      io_write_ready <= $urandom_range(99) < io_write_ready_pct;
      io_read_ready <= $urandom_range(99) < io_read_ready_pct;
    end
  end

  // request buffer and tracker model
  // Entries of one line are served one at a time in entry order, as the request buffer's
  // wait chains do, and a write acquires its line only when it is at the head.
  int rb_used = 0;
  int seq_next = 0;
  slice_addr_t act_slice_addr[int];
  int acq_q[$];
  int commit_q[$];
  int rdy_q[$];
  int entered_w = 0;
  int entered_r = 0;
  int finished = 0;

  function automatic bit line_head(int seq, slice_addr_t slice_addr);
    foreach (act_slice_addr[k]) if (k < seq && act_slice_addr[k] == slice_addr) return 0;
    return 1;
  endfunction

  function automatic la_t la_of(slice_addr_t slice_addr);
    la_t la;
    la[`BZ_LA_W-1:4] = slice_addr;
    la[3:0] = 4'h0;
    la[3:0] = slice_of(la) ^ slice_id;
    return la;
  endfunction

  task automatic run_write(int seq, int slot, int u, int my_epoch);
    slice_addr_t slice_addr = act_slice_addr[seq];
    la_t  la = la_of(slice_addr);
    while (!line_head(
        seq, slice_addr
    )) begin
      @(posedge clk);
      if (epoch != my_epoch) return;
    end
    repeat ($urandom_range(trk_delay_max)) @(posedge clk);
    if (epoch != my_epoch) return;
    if (debug) $display("[%0d] write %0d slot %0d at head", cycle, u, slot);
    acq_q.push_back(slot);
    while (!t_acq[u]) begin
      @(posedge clk);
      if (epoch != my_epoch) return;
    end
    repeat ($urandom_range(trk_delay_max)) @(posedge clk);
    if (debug) $display("[%0d] write %0d slot %0d acquired", cycle, u, slot);
    while (!io_commit_ok[slot]) begin
      @(posedge clk);
      if (epoch != my_epoch) return;
    end
    if (debug) $display("[%0d] write %0d slot %0d may commit", cycle, u, slot);
    if (epoch != my_epoch) return;
    // the port's permission must follow the per-id order of the writes
    for (int i = 0; i < aw_ord[t_id[u]].size(); i++) begin
      automatic int p = aw_ord[t_id[u]][i];
      if (p == u) break;
      if (!t_err[p] && !t_commit[p])
        fail($sformatf("io_commit_ok for write %0d before write %0d of its id committed", u, p));
    end
    begin
      automatic line_t v = mem_get(la);
      automatic logic [63:0] m = db_mask[`BZ_DB_IO_BASE+slot];
      for (int k = 0; k < 64; k++) if (m[k]) v[k*8+:8] = db_data[`BZ_DB_IO_BASE+slot][k*8+:8];
      mem[la] = v;
    end
    t_commit[u] = 1'b1;
    commit_q.push_back(slot);
    act_slice_addr.delete(seq);
  endtask

  task automatic run_read(int seq, int slot, int my_epoch);
    slice_addr_t slice_addr = act_slice_addr[seq];
    la_t  la = la_of(slice_addr);
    int   line = -1;
    while (!line_head(
        seq, slice_addr
    )) begin
      @(posedge clk);
      if (epoch != my_epoch) return;
    end
    repeat ($urandom_range(trk_delay_max)) @(posedge clk);
    while (line < 0) begin
      for (int l = 0; l < POOL_LINES; l++) if (!db_held[l] && line < 0) line = l;
      if (line < 0) @(posedge clk);
      if (epoch != my_epoch) return;
    end
    db_held[line] = 1'b1;
    db_data[line] = mem_get(la);
    rdy_q.push_back((line << 4) | (mem_err_line.exists(la) << 3) | slot);
    act_slice_addr.delete(seq);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      io_ready <= 1'b0;
    end else begin
      if (io_valid && io_ready) begin
        automatic logic [`BZ_OP_W-1:0] op = io_payload[`BZ_PL_OP];
        automatic int slot = int'(io_payload[`BZ_PL_SRC]) & 7;
        automatic int seq = seq_next++;
        rb_used++;
        if (rb_used > `BZ_RB_IO_N) fail("more than eight i/o request-buffer entries");
        if (io_payload[`BZ_PL_KIND] != `BZ_KIND_IO || io_payload[`BZ_PL_ERR] != `BZ_ERR_NONE ||
            io_payload[`BZ_PL_TXN] != '0 || io_payload[9:7] != '0)
          fail($sformatf("entry payload %h", io_payload));
        act_slice_addr[seq] = io_slice_addr;
        if (debug)
          $display("[%0d] entry %0d op %0d slot %0d line %h", cycle, seq, op, slot, io_slice_addr);
        if (op == `BZ_OP_IO_READ) begin
          automatic int ms = epoch;
          entered_r++;
          fork
            run_read(seq, slot, ms);
          join_none
        end else if (op == `BZ_OP_IO_WRITE || op == `BZ_OP_IO_WRITE_PART) begin
          automatic int u = slot_uid[slot];
          automatic int ms = epoch;
          entered_w++;
          if (io_slice_addr != t_addr[u][`BZ_PA_W-1:10])
            fail($sformatf("write %0d entered with line %h", u, io_slice_addr));
          if ((op == `BZ_OP_IO_WRITE) != (&t_mask[u]))
            fail($sformatf("write %0d entered as op %0d with mask %h", u, op, t_mask[u]));
          if (db_mask[`BZ_DB_IO_BASE+slot] != t_mask[u])
            fail($sformatf(
                 "write %0d line mask %h, expected %h", u, db_mask[`BZ_DB_IO_BASE+slot], t_mask[u]
                 ));
          for (int k = 0; k < 64; k++)
          if (t_mask[u][k] && db_data[`BZ_DB_IO_BASE+slot][k*8+:8] != t_bytes[u][k*8+:8])
            fail($sformatf("write %0d byte %0d in line differs", u, k));
          for (int i = 0; i < aw_ord[t_id[u]].size(); i++) begin
            automatic int p = aw_ord[t_id[u]][i];
            if (p == u) break;
            if (!t_err[p] && !t_acq[p])
              fail($sformatf("write %0d entered before write %0d of its id acquired", u, p));
          end
          fork
            run_write(seq, slot, u, ms);
          join_none
        end else begin
          fail($sformatf("entry with op %0d", op));
        end
      end
      io_ready <= $urandom_range(99) < rb_ready_pct;
    end
  end

  // tracker pulses, one of each kind per cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      io_acquire_valid <= 1'b0;
      io_commit_valid <= 1'b0;
      io_rdy_valid <= 1'b0;
    end else begin
      io_acquire_valid <= 1'b0;
      io_commit_valid <= 1'b0;
      io_rdy_valid <= 1'b0;
      if (acq_q.size() > 0) begin
        automatic int s = acq_q.pop_front();
        io_acquire_valid <= 1'b1;
        io_acquire_slot  <= 3'(s);
        t_acq[slot_uid[s]] = 1'b1;
      end
      if (commit_q.size() > 0) begin
        io_commit_valid <= 1'b1;
        io_commit_slot  <= 3'(commit_q.pop_front());
        rb_used--;
        finished++;
      end
      if (rdy_q.size() > 0) begin
        automatic int v = rdy_q.pop_front();
        io_rdy_valid <= 1'b1;
        io_rdy_slot  <= 3'(v & 7);
        io_rdy_err   <= v[3];
        io_rdy_line  <= 5'(v >> 4);
        rb_used--;
        finished++;
      end
    end
  end

  // reset and init rules at the ports
  bit rst_seen = 1'b0;
  bit init_seen = 1'b0;
  bit was_reset = 1'b0;
  always @(posedge clk) begin
    if (rst_seen && (s_axi_awready || s_axi_wready || s_axi_arready || s_axi_bvalid || s_axi_rvalid ||
                     io_valid || io_write_valid || io_read_valid || io_clear_valid || io_release_valid || io_err_valid))
      fail("valid or ready output high after a reset edge");
    if (was_reset && !init_seen && (s_axi_awready || s_axi_wready || s_axi_arready))
      fail("slave ready high before init_done");
    rst_seen  <= !rst_n;
    init_seen <= init_done && rst_n;
    if (!rst_n) was_reset <= 1'b1;
  end

  // test flow
  task automatic reset_dut(int init_cycles);
    rst_n <= 1'b0;
    init_done <= 1'b0;
    @(posedge clk);
    epoch++;
    repeat (2) @(posedge clk);
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    for (int i = 0; i < IDS; i++) begin
      exp_b[i].delete();
      exp_r[i].delete();
      aw_ord[i].delete();
    end
    good_aw.delete();
    err_la_q.delete();
    act_slice_addr.delete();
    acq_q.delete();
    commit_q.delete();
    rdy_q.delete();
    mem_err_line.delete();
    rb_used = 0;
    n_txn = 0;
    err_expect = 0;
    err_seen = 0;
    aw_count = 0;
    ar_count = 0;
    evt_wr_seen = 0;
    evt_rd_seen = 0;
    r_uid = -1;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (init_cycles) @(posedge clk);
    init_done <= 1'b1;
    @(posedge clk);
  endtask

  function automatic bit all_done();
    if (aw_q.size() != 0 || w_q.size() != 0 || ar_q.size() != 0 || r_uid >= 0 || rb_used != 0)
      return 0;
    for (int i = 0; i < IDS; i++) if (exp_b[i].size() != 0 || exp_r[i].size() != 0) return 0;
    return 1;
  endfunction

  task automatic drain(string what);
    longint start = cycle;
    while (!all_done() && cycle - start < longint'(TIMEOUT)) @(posedge clk);
    if (!all_done()) fail($sformatf("%s: traffic did not finish in %0d cycles", what, TIMEOUT));
    repeat (20) @(posedge clk);
  endtask

  task automatic final_checks();
    foreach (exp_mem[la]) begin
      if (mem_get(la) != exp_mem[la])
        fail($sformatf("memory of line %h differs from the expected writes", la));
    end
    for (int l = 0; l < POOL_LINES; l++)
      if (db_held[l]) fail($sformatf("pool line %0d never released", l));
    if (rb_used != 0) fail($sformatf("%0d request-buffer entries left", rb_used));
    if (err_seen != err_expect)
      fail($sformatf("%0d error log pulses, expected %0d", err_seen, err_expect));
    if (evt_wr_seen != aw_count)
      fail($sformatf("%0d write events for %0d AW handshakes", evt_wr_seen, aw_count));
    if (evt_rd_seen != ar_count)
      fail($sformatf("%0d read events for %0d AR handshakes", evt_rd_seen, ar_count));
  endtask

  int passed = 0;
  int failed = 0;

  task automatic finish_test();
    final_checks();
    if (errors == 0) begin
      $display("PASS %s", cur_test);
      passed++;
    end else begin
      $display("FAIL %s (%0d errors)", cur_test, errors);
      failed++;
    end
    errors = 0;
  endtask

  task automatic start_test(string name);
    cur_test = name;
    exp_mem.delete();
    mem.delete();
    reset_dut(20 + $urandom_range(30));
  endtask

  // full lines, then read back
  task automatic t_smoke();
    la_t la[8];
    start_test("io_unit_smoke");
    for (int i = 0; i < 8; i++) begin
      la[i] = make_la(i, 0);
      void'(gen_write(4'(i), {la[i], 6'd0}, 1, 5, INCR, 0));
    end
    drain("writes");
    for (int i = 0; i < 8; i++) void'(gen_read(4'(i + 8), {la[i], 6'd0}, 1, 5, INCR));
    drain("reads");
    finish_test();
  endtask

  // narrow, unaligned and partial writes, then narrow reads of every byte
  task automatic t_narrow();
    start_test("io_unit_narrow");
    for (int r = 0; r < 6; r++) begin
      la_t la[8];
      for (int i = 0; i < 8; i++) begin
        logic [`BZ_PA_W-1:0] a;
        int len, size;
        logic [1:0] b;
        la[i] = make_la(100 + r * 8 + i, 0);
        for (int k = 0; k < 3; k++) begin
          rand_shape(la[i], a, len, size, b);
          void'(gen_write(4'(i), a, len, size, b, 1 + (k & 1)));
        end
      end
      drain("narrow writes");
      for (int i = 0; i < 8; i++) begin
        logic [`BZ_PA_W-1:0] a;
        int len, size;
        logic [1:0] b;
        void'(gen_read(4'(i), {la[i], 6'd0}, 1, 5, INCR));
        for (int k = 0; k < 3; k++) begin
          rand_shape(la[i], a, len, size, b);
          void'(gen_read(4'(i + 8), a, len, size, b));
        end
      end
      drain("narrow reads");
    end
    finish_test();
  endtask

  // wrapping bursts of every span inside a line
  task automatic t_wrap();
    la_t wla[6][4];
    start_test("io_unit_wrap");
    for (int size = 0; size <= 5; size++)
      for (int j = 0; j < 4; j++) wla[size][j] = make_la(200 + size * 4 + j, 0);
    for (int size = 0; size <= 5; size++) begin
      for (int j = 0; j < 4; j++) begin
        automatic int len = (2 << j) - 1;
        automatic int total = (1 << size) * (len + 1);
        if (total <= 64) begin
          automatic la_t la = wla[size][j];
          automatic int  off = $urandom_range(63 / (1 << size)) * (1 << size);
          void'(gen_write(4'(j), {la, 6'(off)}, len, size, WRAP, 1));
          void'(gen_write(4'(j), {la, 6'((off + (1 << size)) % 64)}, len, size, WRAP, 0));
        end
      end
    end
    drain("wrap writes");
    for (int size = 0; size <= 5; size++) begin
      for (int j = 0; j < 4; j++) begin
        automatic int len = (2 << j) - 1;
        automatic int total = (1 << size) * (len + 1);
        if (total <= 64) begin
          automatic la_t la = wla[size][j];
          automatic int  off = $urandom_range(63 / (1 << size)) * (1 << size);
          void'(gen_read(4'(j + 4), {la, 6'(off)}, len, size, WRAP));
          void'(gen_read(4'(j + 4), {la, 6'd0}, 1, 5, INCR));
        end
      end
    end
    drain("wrap reads");
    finish_test();
  endtask

  // every error shape between good writes and reads of the same id
  task automatic t_slverr();
    la_t good = make_la(300, 0);
    la_t other = make_la(301, 1);
    start_test("io_unit_slverr");
    for (int rep = 0; rep < 2; rep++) begin
      void'(gen_write(4'd2, {good, 6'd0}, 1, 5, INCR, 1));
      void'(gen_write(4'd2, {good, 6'd0}, 1, 5, FIXED, 0));
      void'(gen_write(4'd2, {good, 6'd0}, 0, 6, INCR, 0));
      void'(gen_write(4'd2, {good, 6'd40}, 3, 3, INCR, 0));
      void'(gen_write(4'd2, {good, 6'd0}, 3, 5, WRAP, 0));
      void'(gen_write(4'd2, {good, 6'd8}, 2, 3, WRAP, 0));
      void'(gen_write(4'd2, {good, 6'd9}, 1, 3, WRAP, 0));
      void'(gen_write(4'd2, {other, 6'd0}, 1, 5, INCR, 0));
      void'(gen_write(4'd2, {good, 6'd0}, 2, 2, 2'b11, 0));
      void'(gen_write(4'd2, {good, 6'd16}, 1, 4, INCR, 2));
      void'(gen_write(4'd7, {other, 6'd0}, 0, 0, INCR, 0));
    end
    drain("error writes");
    void'(gen_read(4'd3, {good, 6'd0}, 1, 5, INCR));
    void'(gen_read(4'd3, {good, 6'd0}, 1, 5, FIXED));
    void'(gen_read(4'd3, {good, 6'd0}, 0, 7, INCR));
    void'(gen_read(4'd3, {good, 6'd60}, 1, 2, INCR));
    void'(gen_read(4'd3, {good, 6'd0}, 7, 4, WRAP));
    void'(gen_read(4'd3, {other, 6'd0}, 15, 2, INCR));
    void'(gen_read(4'd3, {good, 6'd4}, 3, 2, INCR));
    void'(gen_read(4'd9, {good, 6'd0}, 255, 0, INCR));
    drain("error reads");
    finish_test();
  endtask

  // random traffic on many ids, writes of one id share lines so their order shows
  task automatic t_order(string name, int n, bit with_hold);
    la_t wl[IDS] [2];
    la_t rl[ 16];
    start_test(name);
    for (int i = 0; i < IDS; i++)
      for (int k = 0; k < 2; k++) wl[i][k] = make_la(400 + i * 2 + k, 0);
    for (int i = 0; i < 16; i++) rl[i] = make_la(500 + i, 0);
    for (int t = 0; t < n; t++) begin
      logic [`BZ_PA_W-1:0] a;
      int len, size;
      logic [1:0] b;
      automatic int id = $urandom_range(IDS - 1);
      if ($urandom_range(1) != 0) begin
        if ($urandom_range(9) == 0)
          void'(gen_write(
              4'(id),
              {
                make_la(600 + t, 1'($urandom_range(1))), 6'd0
              },
              1,
              5,
              $urandom_range(
                  3
              ) == 0 ? FIXED : INCR,
              0
          ));
        else begin
          rand_shape(wl[id][$urandom_range(1)], a, len, size, b);
          void'(gen_write(4'(id), a, len, size, b, $urandom_range(2)));
        end
      end else begin
        rand_shape(rl[$urandom_range(15)], a, len, size, b);
        void'(gen_read(4'(id), a, len, size, b));
      end
      if ($urandom_range(3) == 0) @(posedge clk);
    end
    if (with_hold) begin
      int fin;
      repeat (200) @(posedge clk);
      hold_b = 1'b1;
      hold_r = 1'b1;
      repeat (3000) @(posedge clk);
      // with both response channels held, the tracker side must still finish every entry it got
      if (rb_used != 0)
        fail($sformatf("%0d entries still live in the tracker model behind held B and R", rb_used));
      if (act_slice_addr.size() != 0) fail("tracker work waiting behind held B and R");
      if (s_axi_awready && aw_q.size() > 0) fail("AW still accepted with every response held");
      hold_b = 1'b0;
      hold_r = 1'b0;
    end
    drain(name);
    finish_test();
  endtask

  // memory read errors give SLVERR on every beat
  task automatic t_memerr();
    la_t la[4];
    start_test("io_unit_memerr");
    for (int i = 0; i < 4; i++) begin
      la[i] = make_la(700 + i, 0);
      if ((i & 1) != 0) mem_err_line[la[i]] = 1'b1;
    end
    for (int i = 0; i < 4; i++) begin
      void'(gen_read(4'd5, {la[i], 6'd0}, 1, 5, INCR));
      void'(gen_read(4'd5, {la[i], 6'd12}, 4, 2, INCR));
    end
    drain("read errors");
    finish_test();
  endtask

  // reset in the middle of traffic, then traffic again
  task automatic t_reset();
    start_test("io_unit_reset");
    for (int t = 0; t < 60; t++) begin
      logic [`BZ_PA_W-1:0] a;
      int len, size;
      logic [1:0] b;
      rand_shape(make_la(800 + t, 0), a, len, size, b);
      if ((t & 1) != 0) void'(gen_write(4'(t % 5), a, len, size, b, 1));
      else void'(gen_read(4'(t % 3), a, len, size, b));
    end
    repeat (150 + $urandom_range(100)) @(posedge clk);
    exp_mem.delete();
    mem.delete();
    reset_dut(60);
    for (int i = 0; i < 8; i++) begin
      automatic la_t la = make_la(900 + i, 0);
      void'(gen_write(4'(i), {la, 6'd0}, 1, 5, INCR, 2));
      void'(gen_read(4'(i), {make_la(950 + i, 0), 6'd0}, 1, 5, INCR));
    end
    drain("traffic after reset");
    finish_test();
  endtask

  // beat rate, counted from the first to the last handshake of a window
  bit     rate_on = 1'b0;
  int     rate_w_beats;
  int     rate_r_beats;
  longint rate_w_first;
  longint rate_w_last;
  longint rate_r_first;
  longint rate_r_last;

  always @(posedge clk) begin
    if (rate_on && s_axi_wvalid && s_axi_wready) begin
      if (rate_w_beats == 0) rate_w_first = cycle;
      rate_w_last = cycle;
      rate_w_beats++;
    end
    if (rate_on && s_axi_rvalid && s_axi_rready) begin
      if (rate_r_beats == 0) rate_r_first = cycle;
      rate_r_last = cycle;
      rate_r_beats++;
    end
  end

  task automatic rate_start();
    rate_w_beats = 0;
    rate_r_beats = 0;
    rate_on = 1'b1;
  endtask

  task automatic rate_check(string what, int beats, int got, longint first, longint last,
                            bit exact);
    longint span = last - first + 1;
    rate_on = 1'b0;
    $display("%s: %0d beats in %0d cycles, %0.3f beats per cycle", what, got, span,
             real'(got) / real'(span));
    if (got != beats) fail($sformatf("%s: %0d beats, expected %0d", what, got, beats));
    else if (exact && span != longint'(beats))
      fail($sformatf("%s: %0d beats took %0d cycles, expected one beat per cycle", what, beats, span));
  endtask

  // Full-line bursts back to back. The first window of each direction has its bursts
  // accepted and their data ready before the channel opens, so it must move one beat per
  // cycle. The streamed windows also include slot turnaround and are reported only.
  task automatic t_rate();
    la_t la[64];
    int  saved_rb = rb_ready_pct;
    int  saved_io_write = io_write_ready_pct;
    int  saved_io_read = io_read_ready_pct;
    int  saved_delay = trk_delay_max;
    start_test("io_unit_burst_rate");
    rb_ready_pct  = 100;
    io_write_ready_pct = 100;
    io_read_ready_pct = 100;
    trk_delay_max = 0;
    for (int i = 0; i < 64; i++) la[i] = make_la(1000 + i, 0);
    repeat (5) @(posedge clk);

    // write slots full, then the w channel opens
    hold_w = 1'b1;
    for (int i = 0; i < `BZ_IO_SLOTS; i++) void'(gen_write(4'(i), {la[i], 6'd0}, 1, 5, INCR, 0));
    while (aw_q.size() > 0) @(posedge clk);
    repeat (10) @(posedge clk);
    rate_start();
    hold_w = 1'b0;
    drain("held writes");
    rate_check("W, bursts waiting", 2 * `BZ_IO_SLOTS, rate_w_beats, rate_w_first, rate_w_last, 1);

    // r channel held until every read has its line, then opened
    hold_r = 1'b1;
    for (int i = 0; i < `BZ_IO_SLOTS; i++) void'(gen_read(4'(i + 8), {la[i], 6'd0}, 1, 5, INCR));
    while (ar_q.size() > 0 || rb_used != 0 || act_slice_addr.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    rate_start();
    hold_r = 1'b0;
    drain("held reads");
    rate_check("R, bursts waiting", 2 * `BZ_IO_SLOTS, rate_r_beats, rate_r_first, rate_r_last, 1);

    // streamed
    rate_start();
    for (int i = 0; i < 64; i++) void'(gen_write(4'(i % IDS), {la[i], 6'd0}, 1, 5, INCR, 0));
    drain("streamed writes");
    rate_check("W, streamed", 128, rate_w_beats, rate_w_first, rate_w_last, 0);
    rate_start();
    for (int i = 0; i < 64; i++) void'(gen_read(4'(i % IDS), {la[i], 6'd0}, 1, 5, INCR));
    drain("streamed reads");
    rate_check("R, streamed", 128, rate_r_beats, rate_r_first, rate_r_last, 0);

    rb_ready_pct  = saved_rb;
    io_write_ready_pct = saved_io_write;
    io_read_ready_pct = saved_io_read;
    trk_delay_max = saved_delay;
    finish_test();
  endtask

  initial begin
    string only;
    if (!$value$plusargs("TEST=%s", only)) only = "";
    repeat (2) @(posedge clk);
    if (only == "" || only == "io_unit_smoke") t_smoke();
    if (only == "" || only == "io_unit_narrow") t_narrow();
    if (only == "" || only == "io_unit_wrap") t_wrap();
    if (only == "" || only == "io_unit_slverr") t_slverr();
    if (only == "" || only == "io_unit_memerr") t_memerr();
    if (only == "" || only == "io_unit_order") t_order("io_unit_order", 600, 0);
    rb_ready_pct  = 30;
    io_write_ready_pct = 40;
    io_read_ready_pct = 40;
    trk_delay_max = 60;
    if (only == "" || only == "io_unit_order_slow") t_order("io_unit_order_slow", 400, 0);
    rb_ready_pct = 90;
    io_write_ready_pct = 90;
    io_read_ready_pct = 90;
    bready_pct = 100;
    rready_pct = 100;
    aw_gap_pct = 0;
    w_gap_pct = 0;
    ar_gap_pct = 0;
    trk_delay_max = 4;
    if (only == "" || only == "io_unit_order_fast") t_order("io_unit_order_fast", 600, 0);
    if (only == "" || only == "io_unit_burst_rate") t_rate();
    bready_pct = 80;
    rready_pct = 80;
    if (only == "" || only == "io_unit_backpressure") t_order("io_unit_backpressure", 300, 1);
    if (only == "" || only == "io_unit_reset") t_reset();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // cycle watchdog
  initial begin
    #(64'd10 * 64'd4000000);
    $display("FAIL watchdog: the run did not end in 4000000 cycles");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
