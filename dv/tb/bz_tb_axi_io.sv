`include "bz_defs.vh"

package bz_tb_io_pkg;

  import bz_tb_cfg_pkg::*;

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  // a legal wrap burst whose region fits in the line is served
  bit wrap_legal = 1;

  class bz_tb_io_txn;
    int unsigned  tag;
    bit           write;
    logic [3:0]   id;
    logic [45:0]  addr;
    logic [7:0]   len;
    logic [2:0]   size;
    logic [1:0]   burst;
    logic [255:0] wdata[$];
    logic [31:0]  wstrb[$];
    int           w_hold;
    bit           bad;
    bit           resp_any;
    logic [511:0] line_data;
    logic [63:0]  line_mask;

    // progress
    bit           aw_done;
    longint       aw_cycle;
    int           w_sent;
    bit           w_done;
    bit           done;
    bit           lost;
    longint       issued;
    longint       accepted;
    longint       finished;
    time          handed;
    logic [1:0]   resp;
    logic [255:0] rdata[$];
    logic [1:0]   rresp[$];
    int unsigned  hist_first;

    // line values at the reads' positions in the line order, filled by the reference model
    logic [511:0] allowed[$];
    bz_tb_io_txn  peers[$];

    function new();
      tag = 0;
      w_hold = 0;
      bad = 0;
      resp_any = 0;
      line_data = '0;
      line_mask = '0;
      aw_done = 0;
      aw_cycle = 0;
      w_sent = 0;
      w_done = 0;
      done = 0;
      lost = 0;
      resp = '0;
    endfunction

    function logic [39:0] la();
      return addr[45:6];
    endfunction

    function string name();
      return $sformatf("I/O %s %0d id %0d addr %h len %0d size %0d burst %0d", write ? "write" : "read", tag, id,
                       addr, len, size, burst);
    endfunction
  endclass

  // transactions accepted by the port, taken by the reference model
  bz_tb_io_txn model_q[$];
  bz_tb_io_txn read_done_q[$];
  bz_tb_io_txn all_txns[$];
  int unsigned next_tag = 0;
  int          writes_done = 0;
  int          reads_done = 0;
  int          io_errors = 0;

  // own random source, so that the other models draw the same numbers with or without I/O traffic
  longint unsigned io_rng = 64'h1234_5678_9abc_def1;

  function automatic void io_seed(longint unsigned value);
    io_rng = value * 64'h9e37_79b9_7f4a_7c15 + 64'h2545_f491_4f6c_dd1d;
    if (io_rng == 0) io_rng = 1;
  endfunction

  function automatic int unsigned io_rnd(int unsigned range);
    io_rng ^= io_rng << 13;
    io_rng ^= io_rng >> 7;
    io_rng ^= io_rng << 17;
    if (range == 0) return 0;
    return int'(io_rng[47:16] % range);
  endfunction

  function automatic bit io_chance(int pct);
    if (pct <= 0) return 0;
    if (pct >= 100) return 1;
    return io_rnd(100) < pct;
  endfunction

  // burst arithmetic
  function automatic logic [45:0] beat_addr(bz_tb_io_txn t, int n);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned span;
    longint unsigned low;
    bytes   = longint'(1) << t.size;
    aligned = (longint'(t.addr) / bytes) * bytes;
    if (t.burst == BURST_FIXED || n == 0) return t.addr;
    if (t.burst == BURST_WRAP) begin
      span = bytes * (longint'(t.len) + 1);
      low  = (longint'(t.addr) / span) * span;
      return 46'(low + ((aligned - low + longint'(n) * bytes) % span));
    end
    return 46'(aligned + longint'(n) * bytes);
  endfunction

  function automatic logic [31:0] beat_lanes(bz_tb_io_txn t, int n);
    logic [31:0] lanes;
    longint unsigned addr;
    longint unsigned bytes;
    longint unsigned top;
    if (t.size > 3'd5) return '1;
    addr  = longint'(beat_addr(t, n));
    bytes = longint'(1) << t.size;
    top   = (addr / bytes) * bytes + bytes;
    lanes = '0;
    for (longint unsigned b = addr; b < top; b++) lanes[int'(b % 32)] = 1'b1;
    return lanes;
  endfunction

  function automatic bit burst_bad(bz_tb_io_txn t);
    if (t.burst == BURST_FIXED || t.burst == 2'b11) return 1;
    if (t.size > 3'd5) return 1;
    if (t.burst == BURST_WRAP) begin
      if (!wrap_legal || !(t.len inside {8'd1, 8'd3, 8'd7, 8'd15})) return 1;
      if (longint'(t.addr) % (longint'(1) << t.size) != 0) return 1;
      if ((longint'(1) << t.size) * (longint'(t.len) + 1) > 64) return 1;
    end
    for (int n = 0; n <= int'(t.len); n++) if (beat_addr(t, n) >> 6 != t.addr >> 6) return 1;
    if (slice_of(t.addr[45:6]) != slice_id) return 1;
    return 0;
  endfunction

  // bytes of the line that a burst writes or reads
  function automatic void build_image(bz_tb_io_txn t);
    logic [31:0] lanes;
    longint unsigned base;
    int offset;
    t.line_data = '0;
    t.line_mask = '0;
    if (t.bad) return;
    for (int n = 0; n <= int'(t.len); n++) begin
      lanes = beat_lanes(t, n);
      if (t.write) lanes &= t.wstrb[n];
      base = (longint'(beat_addr(t, n)) / 32) * 32;
      for (int l = 0; l < 32; l++) begin
        if (lanes[l]) begin
          offset = int'((base + longint'(l)) % 64);
          t.line_mask[offset] = 1'b1;
          if (t.write) t.line_data[8*offset+:8] = t.wdata[n][8*l+:8];
        end
      end
    end
  endfunction

  function automatic bz_tb_io_txn make_txn(bit write, logic [3:0] id, logic [45:0] addr, int len, int size,
                                           logic [1:0] burst);
    bz_tb_io_txn t;
    t       = new();
    t.tag   = next_tag++;
    t.write = write;
    t.id    = id;
    t.addr  = addr;
    t.len   = 8'(len);
    t.size  = 3'(size);
    t.burst = burst;
    t.bad   = burst_bad(t);
    return t;
  endfunction

  // write data of every beat: the byte of line offset o is pattern[o], strobes as given
  function automatic void fill_write(bz_tb_io_txn t, logic [511:0] pattern, logic [63:0] strb_line);
    logic [31:0] lanes;
    longint unsigned base;
    int offset;
    t.wdata.delete();
    t.wstrb.delete();
    for (int n = 0; n <= int'(t.len); n++) begin
      logic [255:0] data;
      logic [31:0] strb;
      lanes = beat_lanes(t, n);
      base  = (longint'(beat_addr(t, n)) / 32) * 32;
      data  = '0;
      strb  = '0;
      for (int l = 0; l < 32; l++) begin
        offset = int'((base + longint'(l)) % 64);
        data[8*l+:8] = pattern[8*offset+:8];
        if (lanes[l] && strb_line[offset]) strb[l] = 1'b1;
      end
      t.wdata.push_back(data);
      t.wstrb.push_back(strb);
    end
    build_image(t);
  endfunction

  function automatic logic [511:0] merge(logic [511:0] base, logic [511:0] data, logic [63:0] mask);
    logic [511:0] value;
    value = base;
    for (int b = 0; b < 64; b++) if (mask[b]) value[8*b+:8] = data[8*b+:8];
    return value;
  endfunction

  // the bytes a finished read returned, placed in the line
  function automatic logic [511:0] read_image(bz_tb_io_txn t);
    logic [511:0] value;
    logic [31:0] lanes;
    longint unsigned base;
    int offset;
    value = '0;
    for (int n = 0; n <= int'(t.len) && n < t.rdata.size(); n++) begin
      lanes = beat_lanes(t, n);
      base  = (longint'(beat_addr(t, n)) / 32) * 32;
      for (int l = 0; l < 32; l++) begin
        offset = int'((base + longint'(l)) % 64);
        if (lanes[l]) value[8*offset+:8] = t.rdata[n][8*l+:8];
      end
    end
    return value;
  endfunction

  function automatic void io_error(string msg);
    io_errors++;
    bz_tb_sb_pkg::sb_error($sformatf("I/O port: %s", msg));
  endfunction

endpackage

module bz_tb_axi_io (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic [`BZ_IOID_W-1:0] awid,
    output logic [  `BZ_PA_W-1:0] awaddr,
    output logic [           7:0] awlen,
    output logic [           2:0] awsize,
    output logic [           1:0] awburst,
    output logic                  awvalid,
    input  logic                  awready,
    output logic [`BZ_DATA_W-1:0] wdata,
    output logic [`BZ_STRB_W-1:0] wstrb,
    output logic                  wlast,
    output logic                  wvalid,
    input  logic                  wready,
    input  logic [`BZ_IOID_W-1:0] bid,
    input  logic [           1:0] bresp,
    input  logic                  bvalid,
    output logic                  bready,
    output logic [`BZ_IOID_W-1:0] arid,
    output logic [  `BZ_PA_W-1:0] araddr,
    output logic [           7:0] arlen,
    output logic [           2:0] arsize,
    output logic [           1:0] arburst,
    output logic                  arvalid,
    input  logic                  arready,
    input  logic [`BZ_IOID_W-1:0] rid,
    input  logic [`BZ_DATA_W-1:0] rdata,
    input  logic [           1:0] rresp,
    input  logic                  rlast,
    input  logic                  rvalid,
    output logic                  rready
);

  import bz_tb_cfg_pkg::*;
  import bz_tb_io_pkg::*;

  int timeout = 5000;

  // channel pacing, percent of cycles
  int aw_gap_pct = 0;
  int w_gap_pct = 0;
  int ar_gap_pct = 0;
  int bready_pct = 100;
  int rready_pct = 100;
  longint b_stall_until = 0;
  longint r_stall_until = 0;

  bz_tb_io_txn aw_q[$];
  bz_tb_io_txn w_q[$];
  bz_tb_io_txn b_q[$];
  bz_tb_io_txn ar_q[$];
  bz_tb_io_txn r_q[$];
  bz_tb_io_txn r_cur;

  initial begin
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    awid    = '0;
    awaddr  = '0;
    awlen   = '0;
    awsize  = '0;
    awburst = '0;
    wdata   = '0;
    wstrb   = '0;
    wlast   = 1'b0;
    arid    = '0;
    araddr  = '0;
    arlen   = '0;
    arsize  = '0;
    arburst = '0;
    r_cur   = null;
  end

  function automatic bit idle();
    return aw_q.size() == 0 && w_q.size() == 0 && b_q.size() == 0 && ar_q.size() == 0 && r_q.size() == 0 &&
        r_cur == null;
  endfunction

  function automatic int outstanding();
    return aw_q.size() + b_q.size() + ar_q.size() + r_q.size() + (r_cur != null ? 1 : 0);
  endfunction

  // issue
  function automatic void issue(bz_tb_io_txn t);
    t.issued = cycle;
    all_txns.push_back(t);
    if (t.write) begin
      if (t.wdata.size() != int'(t.len) + 1) io_error($sformatf("%s issued with %0d beats", t.name(), t.wdata.size()));
      aw_q.push_back(t);
      w_q.push_back(t);
    end else begin
      ar_q.push_back(t);
    end
  endfunction

  function automatic bz_tb_io_txn write_burst(logic [3:0] id, logic [45:0] addr, int len, int size,
                                              logic [1:0] burst, logic [511:0] pattern, logic [63:0] strb_line,
                                              int w_hold = 0);
    bz_tb_io_txn t;
    t = make_txn(1, id, addr, len, size, burst);
    t.w_hold = w_hold;
    fill_write(t, pattern, strb_line);
    issue(t);
    return t;
  endfunction

  function automatic bz_tb_io_txn read_burst(logic [3:0] id, logic [45:0] addr, int len, int size,
                                             logic [1:0] burst);
    bz_tb_io_txn t;
    t = make_txn(0, id, addr, len, size, burst);
    build_image(t);
    issue(t);
    return t;
  endfunction

  task automatic wait_txn(bz_tb_io_txn t, output bit ok, input int limit = 0);
    int waited;
    if (limit == 0) limit = timeout;
    waited = 0;
    ok = 1;
    while (!t.done && !t.lost) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        tb_error($sformatf("%s not finished in %0d cycles", t.name(), limit));
        ok = 0;
        return;
      end
    end
    if (t.lost) ok = 0;
  endtask

  task automatic wait_all(output bit ok, input int limit = 0);
    int waited;
    if (limit == 0) limit = timeout;
    waited = 0;
    ok = 1;
    while (!idle()) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        tb_error($sformatf("I/O port: %0d transactions not finished in %0d cycles (AW %0d, W %0d, B %0d, AR %0d, R %0d)",
                           outstanding(), limit, aw_q.size(), w_q.size(), b_q.size(), ar_q.size(),
                           r_q.size() + (r_cur != null ? 1 : 0)));
        ok = 0;
        return;
      end
    end
  endtask

  // whole-line accesses
  task automatic write_line(input logic [`BZ_IOID_W-1:0] id, input logic [39:0] la, input logic [511:0] data,
                            input logic [63:0] strb, output logic [1:0] resp, output bit ok);
    bz_tb_io_txn t;
    t = write_burst(id, {la, 6'b0}, 1, 5, BURST_INCR, data, strb);
    wait_txn(t, ok);
    resp = t.resp;
  endtask

  task automatic read_line(input logic [`BZ_IOID_W-1:0] id, input logic [39:0] la, output logic [511:0] data,
                           output logic [1:0] resp, output bit ok);
    bz_tb_io_txn t;
    t = read_burst(id, {la, 6'b0}, 1, 5, BURST_INCR);
    wait_txn(t, ok);
    data = read_image(t);
    resp = t.resp;
  endtask

  // response checks
  function automatic void check_b(bz_tb_io_txn t, logic [1:0] resp);
    t.resp     = resp;
    t.done     = 1;
    t.finished = cycle;
    writes_done++;
    if (!t.w_done) io_error($sformatf("B for %s before its last W beat", t.name()));
    if (t.bad && resp != `BZ_AXI_RESP_SLVERR) io_error($sformatf("%s answered %0d, expected SLVERR", t.name(), resp));
    if (!t.bad && resp != `BZ_AXI_RESP_OKAY) io_error($sformatf("%s answered %0d, expected OKAY", t.name(), resp));
  endfunction

  function automatic void check_r(bz_tb_io_txn t);
    logic [1:0] resp;
    logic [511:0] value;
    t.done     = 1;
    t.finished = cycle;
    reads_done++;
    resp = `BZ_AXI_RESP_OKAY;
    foreach (t.rresp[n]) if (t.rresp[n] != `BZ_AXI_RESP_OKAY) resp = t.rresp[n];
    foreach (t.rresp[n])
    if (t.rresp[n] != t.rresp[0]) io_error($sformatf("%s returned mixed responses", t.name()));
    t.resp = resp;
    if (t.bad) begin
      if (resp != `BZ_AXI_RESP_SLVERR) io_error($sformatf("%s answered %0d, expected SLVERR", t.name(), resp));
      foreach (t.rdata[n]) if (t.rdata[n] != '0) io_error($sformatf("%s beat %0d carries data with SLVERR", t.name(), n));
      return;
    end
    if (resp != `BZ_AXI_RESP_OKAY) begin
      if (!t.resp_any) io_error($sformatf("%s answered %0d, expected OKAY", t.name(), resp));
      return;
    end
    // the reference model checks the data against the read's place in the line order
    if (!model_off) begin
      t.handed = $time;
      read_done_q.push_back(t);
      return;
    end
    value = read_image(t);
    bz_tb_sb_pkg::sb_io_read(t.la(), t.hist_first, value, t.line_mask, t.name());
  endfunction

  // A burst issued in the cycle that reset ends is kept, because the test may offer it
  // before this block sees rst_n rise.
  function automatic void lose_all();
    bz_tb_io_txn keep_aw[$];
    bz_tb_io_txn keep_ar[$];
    foreach (aw_q[i]) begin
      if (aw_q[i].issued == cycle) keep_aw.push_back(aw_q[i]);
      else aw_q[i].lost = 1;
    end
    foreach (ar_q[i]) begin
      if (ar_q[i].issued == cycle) keep_ar.push_back(ar_q[i]);
      else ar_q[i].lost = 1;
    end
    foreach (w_q[i]) w_q[i].lost = 1;
    foreach (b_q[i]) b_q[i].lost = 1;
    foreach (r_q[i]) r_q[i].lost = 1;
    if (r_cur != null) r_cur.lost = 1;
    aw_q = keep_aw;
    w_q  = keep_aw;
    ar_q = keep_ar;
    b_q.delete();
    r_q.delete();
    r_cur = null;
    foreach (keep_aw[i]) keep_aw[i].lost = 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      lose_all();
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      bready  <= 1'b0;
      rready  <= 1'b0;
    end else begin
      // write address
      if (awvalid && awready) begin
        bz_tb_io_txn t;
        t = aw_q.pop_front();
        t.aw_done  = 1;
        t.aw_cycle = cycle;
        t.accepted = cycle;
        b_q.push_back(t);
      end
      if (!awvalid || awready) begin
        if (aw_q.size() > 0 && !io_chance(aw_gap_pct)) begin
          awvalid <= 1'b1;
          awid    <= aw_q[0].id;
          awaddr  <= aw_q[0].addr;
          awlen   <= aw_q[0].len;
          awsize  <= aw_q[0].size;
          awburst <= aw_q[0].burst;
        end else begin
          awvalid <= 1'b0;
        end
      end

      // write data, in AW order, after the hold
      if (wvalid && wready) begin
        bz_tb_io_txn t;
        t = w_q[0];
        t.w_sent++;
        if (t.w_sent == int'(t.len) + 1) begin
          void'(w_q.pop_front());
          t.w_done = 1;
          t.handed = $time;
          if (!t.bad) model_q.push_back(t);
        end
      end
      if (!wvalid || wready) begin
        if (w_q.size() > 0 && w_q[0].aw_done && cycle >= w_q[0].aw_cycle + longint'(w_q[0].w_hold) &&
            !io_chance(w_gap_pct)) begin
          wvalid <= 1'b1;
          wdata  <= w_q[0].wdata[w_q[0].w_sent];
          wstrb  <= w_q[0].wstrb[w_q[0].w_sent];
          wlast  <= w_q[0].w_sent == int'(w_q[0].len);
        end else begin
          wvalid <= 1'b0;
        end
      end

      // write response, oldest write of the ID
      if (bvalid && bready) begin
        int match;
        match = -1;
        foreach (b_q[i]) if (match < 0 && b_q[i].id == bid) match = i;
        if (match < 0) begin
          io_error($sformatf("B with id %0d and no write of that id outstanding", bid));
        end else begin
          check_b(b_q[match], bresp);
          b_q.delete(match);
        end
      end
      bready <= cycle >= b_stall_until && (bready_pct >= 100 || io_chance(bready_pct));

      // read address
      if (arvalid && arready) begin
        bz_tb_io_txn t;
        t = ar_q.pop_front();
        t.accepted   = cycle;
        t.hist_first = bz_tb_sb_pkg::sb_io_read_mark(t.la());
        r_q.push_back(t);
        t.handed = $time;
        if (!t.bad) model_q.push_back(t);
      end
      if (!arvalid || arready) begin
        if (ar_q.size() > 0 && !io_chance(ar_gap_pct)) begin
          arvalid <= 1'b1;
          arid    <= ar_q[0].id;
          araddr  <= ar_q[0].addr;
          arlen   <= ar_q[0].len;
          arsize  <= ar_q[0].size;
          arburst <= ar_q[0].burst;
        end else begin
          arvalid <= 1'b0;
        end
      end

      // read data, oldest read of the ID, one burst at a time
      if (rvalid && rready) begin
        if (r_cur == null) begin
          int match;
          match = -1;
          foreach (r_q[i]) if (match < 0 && r_q[i].id == rid) match = i;
          if (match < 0) io_error($sformatf("R with id %0d and no read of that id outstanding", rid));
          else begin
            r_cur = r_q[match];
            r_q.delete(match);
          end
        end else if (rid != r_cur.id) begin
          io_error($sformatf("R with id %0d inside the burst of %s", rid, r_cur.name()));
        end
        if (r_cur != null) begin
          r_cur.rdata.push_back(rdata);
          r_cur.rresp.push_back(rresp);
          if (rlast != (r_cur.rdata.size() == int'(r_cur.len) + 1))
            io_error($sformatf("%s beat %0d with RLAST %0d", r_cur.name(), r_cur.rdata.size() - 1, rlast));
          if (rlast || r_cur.rdata.size() > int'(r_cur.len)) begin
            check_r(r_cur);
            r_cur = null;
          end
        end
      end
      rready <= cycle >= r_stall_until && (rready_pct >= 100 || io_chance(rready_pct));
    end
  end

  // handshake stability of the slave's outputs
  property hold_p(logic valid, logic ready, logic [511:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  b_hold_a :
  assert property (hold_p(bvalid, bready, 512'({bid, bresp})))
  else io_error("B dropped or changed before BREADY");

  r_hold_a :
  assert property (hold_p(rvalid, rready, 512'({rid, rdata, rresp, rlast})))
  else io_error("R dropped or changed before RREADY");

endmodule
