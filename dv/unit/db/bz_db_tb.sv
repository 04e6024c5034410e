`include "bz_defs.vh"

module bz_db_tb;

  localparam int LINES = `BZ_DB_N;
  localparam int IO_BASE = `BZ_DB_IO_BASE;
  localparam int IO_LINES = LINES - IO_BASE;
  localparam int POOL = IO_BASE;
  localparam int TIMEOUT = 2000;
  localparam int EVENT_BOUND = 8;

  typedef logic [`BZ_DATA_W-1:0] beat_t;
  typedef logic [`BZ_STRB_W-1:0] strb_t;

  // byte origins of the reference model, from the merge rules of the interface
  typedef enum int {
    B_NONE,
    B_FILL,
    B_DIRTY,
    B_IO
  } origin_t;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // dut ports
  logic take_db_line_valid = 1'b0;
  logic take_db_line_ready;
  logic [`BZ_HID_W-1:0] take_db_line_hid = '0;
  logic take_db_line_fixed = 1'b0;
  logic [`BZ_DB_W-1:0] take_db_line_fixed_line = '0;
  logic [`BZ_DB_W-1:0] take_db_line_line;
  logic recall_db_line_valid = 1'b0;
  logic recall_db_line_ready;
  logic [`BZ_HID_W-1:0] recall_db_line_hid = '0;
  logic [`BZ_DB_W-1:0] recall_db_line_line;
  logic dat_valid = 1'b0;
  logic dat_ready;
  logic [`BZ_DAT_W-1:0] dat_flit = '0;
  logic dat_evt_valid;
  logic [`BZ_HID_W-1:0] dat_evt_hid;
  logic [`BZ_DATOP_W-1:0] dat_evt_op;
  logic [`BZ_AGENT_W-1:0] dat_evt_node;
  logic dat_evt_last;
  logic [127:0] dat_evt_data0;
  logic dat_err;
  logic [`BZ_AGENT_W-1:0] dat_err_node;
  logic [`BZ_MHID_W-1:0] dat_err_hid;
  logic send_data_valid = 1'b0;
  logic send_data_ready;
  logic [`BZ_DB_W-1:0] send_data_line = '0;
  logic [`BZ_DAT_W-1:0] send_data_header = '0;
  logic release_valid = 1'b0;
  logic [`BZ_DB_W-1:0] release_line = '0;
  logic recall_release_valid = 1'b0;
  logic [`BZ_DB_W-1:0] recall_release_line = '0;
  logic m_dat_valid;
  logic m_dat_ready = 1'b1;
  logic [`BZ_DAT_W-1:0] m_dat_flit;
  logic buffer_write_valid = 1'b0;
  logic buffer_write_ready;
  logic [`BZ_DB_W-1:0] buffer_write_line = '0;
  logic buffer_write_beat = 1'b0;
  beat_t buffer_write_data = '0;
  logic buffer_write_err = 1'b0;
  logic buffer_read_valid = 1'b0;
  logic buffer_read_ready;
  logic [`BZ_DB_W-1:0] buffer_read_line = '0;
  logic buffer_read_beat = 1'b0;
  logic buffer_read_release = 1'b0;
  logic buffer_read_rvalid;
  beat_t buffer_read_data;
  strb_t buffer_read_strb;
  logic io_write_valid = 1'b0;
  logic io_write_ready;
  logic [`BZ_DB_W-1:0] io_write_line = '0;
  logic io_write_beat = 1'b0;
  beat_t io_write_data = '0;
  strb_t io_write_strb = '0;
  logic io_clear_valid = 1'b0;
  logic [`BZ_DB_W-1:0] io_clear_line = '0;
  logic io_read_valid = 1'b0;
  logic io_read_ready;
  logic [`BZ_DB_W-1:0] io_read_line = '0;
  logic io_read_beat = 1'b0;
  logic io_read_rvalid;
  beat_t io_read_data;
  logic io_release_valid = 1'b0;
  logic [`BZ_DB_W-1:0] io_release_line = '0;
  logic atomic_read_valid = 1'b0;
  logic atomic_read_ready;
  logic [`BZ_DB_W-1:0] atomic_read_line = '0;
  logic atomic_read_beat = 1'b0;
  logic atomic_read_rvalid;
  beat_t atomic_read_data;
  logic atomic_write_valid = 1'b0;
  logic atomic_write_ready;
  logic [`BZ_DB_W-1:0] atomic_write_line = '0;
  logic atomic_write_beat = 1'b0;
  beat_t atomic_write_data = '0;
  strb_t atomic_write_strb = '0;
  logic [`BZ_DB_W:0] free_lines;

  bz_data_buf #(
      .IO_LINES(IO_LINES)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .take_db_line_valid     (take_db_line_valid),
      .take_db_line_ready     (take_db_line_ready),
      .take_db_line_hid       (take_db_line_hid),
      .take_db_line_fixed     (take_db_line_fixed),
      .take_db_line_fixed_line(take_db_line_fixed_line),
      .take_db_line_line      (take_db_line_line),
      .recall_db_line_valid   (recall_db_line_valid),
      .recall_db_line_ready   (recall_db_line_ready),
      .recall_db_line_hid     (recall_db_line_hid),
      .recall_db_line_line    (recall_db_line_line),
      .dat_valid              (dat_valid),
      .dat_ready              (dat_ready),
      .dat_flit               (dat_flit),
      .dat_evt_valid          (dat_evt_valid),
      .dat_evt_hid            (dat_evt_hid),
      .dat_evt_op             (dat_evt_op),
      .dat_evt_node           (dat_evt_node),
      .dat_evt_last           (dat_evt_last),
      .dat_evt_data0          (dat_evt_data0),
      .dat_err                (dat_err),
      .dat_err_node           (dat_err_node),
      .dat_err_hid            (dat_err_hid),
      .send_data_valid        (send_data_valid),
      .send_data_ready        (send_data_ready),
      .send_data_line         (send_data_line),
      .send_data_header       (send_data_header),
      .release_valid          (release_valid),
      .release_line           (release_line),
      .recall_release_valid   (recall_release_valid),
      .recall_release_line    (recall_release_line),
      .m_dat_valid            (m_dat_valid),
      .m_dat_ready            (m_dat_ready),
      .m_dat_flit             (m_dat_flit),
      .buffer_write_valid     (buffer_write_valid),
      .buffer_write_ready     (buffer_write_ready),
      .buffer_write_line      (buffer_write_line),
      .buffer_write_beat      (buffer_write_beat),
      .buffer_write_data      (buffer_write_data),
      .buffer_write_err       (buffer_write_err),
      .buffer_read_valid      (buffer_read_valid),
      .buffer_read_ready      (buffer_read_ready),
      .buffer_read_line       (buffer_read_line),
      .buffer_read_beat       (buffer_read_beat),
      .buffer_read_release    (buffer_read_release),
      .buffer_read_rvalid     (buffer_read_rvalid),
      .buffer_read_data       (buffer_read_data),
      .buffer_read_strb       (buffer_read_strb),
      .io_write_valid         (io_write_valid),
      .io_write_ready         (io_write_ready),
      .io_write_line          (io_write_line),
      .io_write_beat          (io_write_beat),
      .io_write_data          (io_write_data),
      .io_write_strb          (io_write_strb),
      .io_clear_valid         (io_clear_valid),
      .io_clear_line          (io_clear_line),
      .io_read_valid          (io_read_valid),
      .io_read_ready          (io_read_ready),
      .io_read_line           (io_read_line),
      .io_read_beat           (io_read_beat),
      .io_read_rvalid         (io_read_rvalid),
      .io_read_data           (io_read_data),
      .io_release_valid       (io_release_valid),
      .io_release_line        (io_release_line),
      .atomic_read_valid      (atomic_read_valid),
      .atomic_read_ready      (atomic_read_ready),
      .atomic_read_line       (atomic_read_line),
      .atomic_read_beat       (atomic_read_beat),
      .atomic_read_rvalid     (atomic_read_rvalid),
      .atomic_read_data       (atomic_read_data),
      .atomic_write_valid     (atomic_write_valid),
      .atomic_write_ready     (atomic_write_ready),
      .atomic_write_line      (atomic_write_line),
      .atomic_write_beat      (atomic_write_beat),
      .atomic_write_data      (atomic_write_data),
      .atomic_write_strb      (atomic_write_strb),
      .free_lines             (free_lines)
  );

  // error bookkeeping
  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  // reference model of every line
  logic [7:0] ref_byte[LINES][64];
  origin_t ref_origin[LINES][64];
  bit ref_free[LINES];
  int ref_free_count;

  function automatic beat_t rand_beat();
    beat_t b;
    for (int w = 0; w < `BZ_DATA_W / 32; w++) b[w*32+:32] = $urandom;
    return b;
  endfunction

  function automatic void ref_clear(int l);
    for (int b = 0; b < 64; b++) ref_origin[l][b] = B_NONE;
  endfunction

  // a write of class c replaces the bytes that the rules let it replace
  function automatic void ref_write(int l, int beat, beat_t data, strb_t strb, origin_t c);
    for (int b = 0; b < 32; b++) begin
      automatic int i = beat * 32 + b;
      automatic bit take;
      case (c)
        B_FILL:  take = ref_origin[l][i] == B_NONE;
        B_DIRTY: take = ref_origin[l][i] == B_NONE || ref_origin[l][i] == B_FILL;
        default: take = strb[b];
      endcase
      if (take) begin
        ref_byte[l][i]   = data[b*8+:8];
        ref_origin[l][i] = c;
      end
    end
  endfunction

  function automatic beat_t ref_beat(int l, int beat);
    beat_t d;
    for (int b = 0; b < 32; b++) d[b*8+:8] = ref_byte[l][beat*32+b];
    return d;
  endfunction

  function automatic strb_t ref_strb(int l, int beat);
    strb_t s;
    for (int b = 0; b < 32; b++) s[b] = ref_origin[l][beat*32+b] != B_NONE;
    return s;
  endfunction

  function automatic beat_t masked(beat_t d, strb_t s);
    beat_t m;
    for (int b = 0; b < 32; b++) m[b*8+:8] = s[b] ? d[b*8+:8] : 8'h00;
    return m;
  endfunction

  // requester tasks: drive on the falling edge, the transfer is at the next
  // rising edge whose ready was high at the falling edge before it
  task automatic take_tracker(int hid, bit fixed, int fixed_line, output int line);
    int n = 0;
    @(negedge clk);
    take_db_line_valid = 1'b1;
    take_db_line_hid = hid[`BZ_HID_W-1:0];
    take_db_line_fixed = fixed;
    take_db_line_fixed_line = fixed_line[`BZ_DB_W-1:0];
    while (!take_db_line_ready && n < TIMEOUT) begin
      @(negedge clk);
      n++;
    end
    if (n >= TIMEOUT) fail("tracker line never granted");
    line = fixed ? fixed_line : int'(take_db_line_line);
    if (!fixed) begin
      if (!ref_free[line]) fail($sformatf("tracker got line %0d, which is not free", line));
      if (line >= POOL) fail($sformatf("tracker got set-aside line %0d", line));
      if (ref_free_count < 3) fail($sformatf("tracker took a line with %0d free", ref_free_count));
      ref_free[line] = 1'b0;
      ref_free_count--;
      ref_clear(line);
    end
    @(posedge clk);
    @(negedge clk);
    take_db_line_valid = 1'b0;
    take_db_line_fixed = 1'b0;
  endtask

  task automatic take_recall(int hid, output int line);
    int n = 0;
    int low = -1;
    @(negedge clk);
    recall_db_line_valid = 1'b1;
    recall_db_line_hid   = hid[`BZ_HID_W-1:0];
    while (!recall_db_line_ready && n < TIMEOUT) begin
      @(negedge clk);
      n++;
    end
    if (n >= TIMEOUT) fail("recall line never granted");
    line = int'(recall_db_line_line);
    for (int l = POOL - 1; l >= 0; l--) if (ref_free[l]) low = l;
    if (line != low) fail($sformatf("recall got line %0d, the lowest free is %0d", line, low));
    ref_free[line] = 1'b0;
    ref_free_count--;
    ref_clear(line);
    @(posedge clk);
    @(negedge clk);
    recall_db_line_valid = 1'b0;
  endtask

  task automatic return_line(int line, int how);
    @(negedge clk);
    case (how)
      0: begin
        release_valid = 1'b1;
        release_line  = line[`BZ_DB_W-1:0];
      end
      1: begin
        recall_release_valid = 1'b1;
        recall_release_line  = line[`BZ_DB_W-1:0];
      end
      default: begin
        io_release_valid = 1'b1;
        io_release_line  = line[`BZ_DB_W-1:0];
      end
    endcase
    @(posedge clk);
    if (line < POOL) begin
      ref_free[line] = 1'b1;
      ref_free_count++;
    end
    @(negedge clk);
    release_valid = 1'b0;
    recall_release_valid = 1'b0;
    io_release_valid = 1'b0;
  endtask

  task automatic send_dat(int hid, int beat, beat_t data, logic [1:0] op, bit known, int line);
    int n = 0;
    @(negedge clk);
    dat_valid = 1'b1;
    dat_flit = '0;
    dat_flit[`BZ_DAT_OP] = op;
    dat_flit[`BZ_DAT_NODE] = 6'(hid + 3);
    dat_flit[`BZ_DAT_HID] = 7'(hid);
    dat_flit[`BZ_DAT_BEAT] = beat[0];
    dat_flit[`BZ_DAT_LAST] = beat[0];
    dat_flit[`BZ_DAT_DATA] = data;
    while (!dat_ready && n < TIMEOUT) begin
      @(negedge clk);
      n++;
    end
    if (n >= TIMEOUT) fail("inbound data never taken");
    @(posedge clk);
    if (known && op != `BZ_DAT_ATOMIC_DATA) ref_write(line, beat, data, '1, B_DIRTY);
    @(negedge clk);
    dat_valid = 1'b0;

    // the flit waits in the input register for the write port
    n = 0;
    while (!(known ? dat_evt_valid : dat_err) && n < EVENT_BOUND) begin
      @(negedge clk);
      n++;
    end
    if (known) begin
      if (!dat_evt_valid || dat_evt_hid != hid[`BZ_HID_W-1:0] || dat_evt_op != op ||
          dat_evt_last != beat[0] || dat_evt_data0 != data[127:0])
        fail($sformatf("data event of hid %0d", hid));
    end else if (!dat_err || dat_err_hid != 7'(hid)) begin
      fail($sformatf("no drop report for hid %0d", hid));
    end
  endtask

  task automatic send_fill(int line, int beat, beat_t data);
    int n = 0;
    @(negedge clk);
    buffer_write_valid = 1'b1;
    buffer_write_line  = line[`BZ_DB_W-1:0];
    buffer_write_beat  = beat[0];
    buffer_write_data  = data;
    while (!buffer_write_ready && n < TIMEOUT) begin
      @(negedge clk);
      n++;
    end
    if (n >= TIMEOUT) fail("fill never taken");
    @(posedge clk);
    ref_write(line, beat, data, '1, B_FILL);
    @(negedge clk);
    buffer_write_valid = 1'b0;
  endtask

  task automatic send_io_write(int line, int beat, beat_t data, strb_t strb);
    int n = 0;
    @(negedge clk);
    io_write_valid = 1'b1;
    io_write_line  = line[`BZ_DB_W-1:0];
    io_write_beat  = beat[0];
    io_write_data  = data;
    io_write_strb  = strb;
    while (!io_write_ready && n < TIMEOUT) begin
      @(negedge clk);
      n++;
    end
    if (n >= TIMEOUT) fail("I/O write beat never taken");
    @(posedge clk);
    ref_write(line, beat, data, strb, B_IO);
    @(negedge clk);
    io_write_valid = 1'b0;
  endtask

  task automatic send_atomic_write(int line, int beat, beat_t data, strb_t strb);
    int n = 0;
    @(negedge clk);
    atomic_write_valid = 1'b1;
    atomic_write_line  = line[`BZ_DB_W-1:0];
    atomic_write_beat  = beat[0];
    atomic_write_data  = data;
    atomic_write_strb  = strb;
    while (!atomic_write_ready && n < TIMEOUT) begin
      @(negedge clk);
      n++;
    end
    if (n >= TIMEOUT) fail("atomic write never taken");
    @(posedge clk);
    for (int b = 0; b < 32; b++) if (strb[b]) ref_byte[line][beat*32+b] = data[b*8+:8];
    @(negedge clk);
    atomic_write_valid = 1'b0;
  endtask

  task automatic clear_io(int line);
    @(negedge clk);
    io_clear_valid = 1'b1;
    io_clear_line  = line[`BZ_DB_W-1:0];
    @(posedge clk);
    ref_clear(line);
    @(negedge clk);
    io_clear_valid = 1'b0;
  endtask

  // the three reads: 0 memory write, 1 i/o, 2 atomic; data one cycle later
  task automatic read_beat(int port, int line, int beat, bit release_it, string what);
    int n = 0;
    beat_t exp_data = ref_beat(line, beat);
    strb_t exp_strb = ref_strb(line, beat);
    @(negedge clk);
    case (port)
      0: begin
        buffer_read_valid   = 1'b1;
        buffer_read_line    = line[`BZ_DB_W-1:0];
        buffer_read_beat    = beat[0];
        buffer_read_release = release_it;
      end
      1: begin
        io_read_valid = 1'b1;
        io_read_line  = line[`BZ_DB_W-1:0];
        io_read_beat  = beat[0];
      end
      default: begin
        atomic_read_valid = 1'b1;
        atomic_read_line  = line[`BZ_DB_W-1:0];
        atomic_read_beat  = beat[0];
      end
    endcase
    while (!(port == 0 ? buffer_read_ready : port == 1 ? io_read_ready : atomic_read_ready) && n < TIMEOUT) begin
      @(negedge clk);
      n++;
    end
    if (n >= TIMEOUT) fail($sformatf("%s read never taken", what));
    @(posedge clk);
    if (port == 0 && release_it && line < POOL) begin
      ref_free[line] = 1'b1;
      ref_free_count++;
    end
    @(negedge clk);
    case (port)
      0: buffer_read_valid = 1'b0;
      1: io_read_valid = 1'b0;
      default: atomic_read_valid = 1'b0;
    endcase
    case (port)
      0: begin
        if (!buffer_read_rvalid)
          fail($sformatf("%s: no write data one cycle after the read", what));
        if (buffer_read_strb != exp_strb)
          fail($sformatf(
               "%s: line %0d beat %0d strobes %h, expected %h",
               what,
               line,
               beat,
               buffer_read_strb,
               exp_strb
               ));
        if (masked(buffer_read_data, exp_strb) != masked(exp_data, exp_strb))
          fail($sformatf("%s: line %0d beat %0d write data", what, line, beat));
      end
      1: begin
        if (!io_read_rvalid) fail($sformatf("%s: no I/O data one cycle after the read", what));
        if (masked(io_read_data, exp_strb) != masked(exp_data, exp_strb))
          fail($sformatf("%s: line %0d beat %0d I/O data", what, line, beat));
      end
      default: begin
        if (!atomic_read_rvalid)
          fail($sformatf("%s: no atomic data one cycle after the read", what));
        if (masked(atomic_read_data, exp_strb) != masked(exp_data, exp_strb))
          fail($sformatf("%s: line %0d beat %0d atomic data", what, line, beat));
      end
    endcase
  endtask

  // read-outs to the mesh, checked as they leave
  int out_expect[$];
  beat_t out_data_q[$];

  always @(posedge clk) begin
    if (rst_n && m_dat_valid && m_dat_ready) begin
      if (out_data_q.size() == 0) begin
        fail("read-out flit that no job asked for");
      end else begin
        automatic int beat = out_expect.pop_front();
        automatic beat_t d = out_data_q.pop_front();
        if (m_dat_flit[`BZ_DAT_BEAT] != beat[0] || m_dat_flit[`BZ_DAT_LAST] != beat[0])
          fail("read-out beat fields");
        if (m_dat_flit[`BZ_DAT_DATA] != d) fail("read-out data");
        if (m_dat_flit[`BZ_DAT_HID] != 7'h2a) fail("read-out header");
      end
    end
  end

  task automatic read_out(int line);
    int n = 0;
    @(negedge clk);
    send_data_valid = 1'b1;
    send_data_line = line[`BZ_DB_W-1:0];
    send_data_header = '0;
    send_data_header[`BZ_DAT_HID] = 7'h2a;
    while (!send_data_ready && n < TIMEOUT) begin
      @(negedge clk);
      n++;
    end
    @(posedge clk);
    for (int b = 0; b < 2; b++) begin
      out_expect.push_back(b);
      out_data_q.push_back(ref_beat(line, b));
    end
    @(negedge clk);
    send_data_valid = 1'b0;
  endtask

  task automatic wait_out();
    int n = 0;
    while (out_data_q.size() != 0 && n < TIMEOUT) begin
      @(posedge clk);
      n++;
    end
    if (out_data_q.size() != 0) fail("read-outs never left");
  endtask

  task automatic check_count(string what);
    @(negedge clk);
    @(negedge clk);
    if (int'(free_lines) != ref_free_count)
      fail($sformatf("%s: %0d free lines, expected %0d", what, free_lines, ref_free_count));
  endtask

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

  task automatic t_pool();
    int lines[$];
    int l;
    check_count("after reset");
    // trackers stop with two lines left, recall entries take the rest
    for (int k = 0; k < POOL - 2; k++) begin
      take_tracker(k, 1'b0, 0, l);
      lines.push_back(l);
    end
    repeat (4) @(negedge clk);
    if (take_db_line_ready) fail("tracker ready with two lines free");
    for (int k = 0; k < 2; k++) begin
      take_recall(`BZ_TRK_N + k, l);
      lines.push_back(l);
    end
    check_count("pool empty");
    if (recall_db_line_ready) fail("recall ready with no line free");
    foreach (lines[k]) return_line(lines[k], k % 2);
    check_count("all released");
  endtask

  task automatic t_release_waits();
    int l;
    int x;
    take_tracker(5, 1'b0, 0, l);
    take_tracker(6, 1'b0, 0, x);
    for (int b = 0; b < 2; b++) begin
      send_fill(l, b, rand_beat());
      send_fill(x, b, rand_beat());
    end
    // the egress stalls, so the second line's last beat stays unread
    m_dat_ready = 1'b0;
    read_out(x);
    read_out(l);
    repeat (6) @(negedge clk);
    return_line(l, 0);
    ref_free[l] = 1'b0;
    ref_free_count--;
    check_count("release behind a read-out");
    m_dat_ready = 1'b1;
    wait_out();
    ref_free[l] = 1'b1;
    ref_free_count++;
    check_count("read-out done");
    return_line(x, 1);
    check_count("second line");
  endtask

  task automatic t_release_with_readout();
    int l;
    int n = 0;
    take_tracker(7, 1'b0, 0, l);
    send_fill(l, 0, rand_beat());
    send_fill(l, 1, rand_beat());
    m_dat_ready = 1'b0;
    @(negedge clk);
    while (!send_data_ready && n < TIMEOUT) begin
      @(negedge clk);
      n++;
    end

    // read-out and release in one cycle
    send_data_valid = 1'b1;
    send_data_line = l[`BZ_DB_W-1:0];
    send_data_header = '0;
    send_data_header[`BZ_DAT_HID] = 7'h2a;
    release_valid = 1'b1;
    release_line = l[`BZ_DB_W-1:0];
    @(posedge clk);
    for (int b = 0; b < 2; b++) begin
      out_expect.push_back(b);
      out_data_q.push_back(ref_beat(l, b));
    end
    @(negedge clk);
    send_data_valid = 1'b0;
    release_valid   = 1'b0;
    check_count("release in the read-out cycle");

    m_dat_ready = 1'b1;
    wait_out();
    ref_free[l] = 1'b1;
    ref_free_count++;
    check_count("read-out of a released line done");
  endtask

  task automatic t_recall_reuse();
    int other;
    int first;
    int second;
    int hid = `BZ_TRK_N + 2;
    // the first line sits above a line that is freed before the second take
    take_recall(`BZ_TRK_N + 1, other);
    take_recall(hid, first);
    send_dat(hid, 0, rand_beat(), `BZ_DAT_SNP_DATA, 1'b1, first);
    send_dat(hid, 1, rand_beat(), `BZ_DAT_SNP_DATA, 1'b1, first);
    read_beat(0, first, 0, 1'b0, "first recall line, beat 0");
    return_line(other, 1);

    // the entry takes a new line while its memory write still has a beat to read
    take_recall(hid, second);
    if (second >= first) fail($sformatf("second recall line %0d not below %0d", second, first));
    send_dat(hid, 1, rand_beat(), `BZ_DAT_SNP_DATA, 1'b1, second);
    send_dat(hid, 0, rand_beat(), `BZ_DAT_SNP_DATA, 1'b1, second);
    read_beat(0, first, 1, 1'b1, "first recall line, beat 1");
    read_beat(0, second, 0, 1'b0, "second recall line, beat 0");
    read_beat(0, second, 1, 1'b1, "second recall line, beat 1");
    check_count("both recall lines written out");
  endtask

  task automatic t_io_merge();
    int io = IO_BASE + 3;
    int l;
    strb_t s0 = strb_t'($urandom) & 32'h0ff0_f00f;
    strb_t s1 = strb_t'($urandom) | 32'h8000_0001;
    // partial i/o write, then the dirty copy comes back and is merged under the mask
    clear_io(io);
    send_io_write(io, 0, rand_beat(), s0);
    send_io_write(io, 1, rand_beat(), s1);
    send_io_write(io, 1, rand_beat(), 32'h0000_ff00);
    read_beat(0, io, 0, 1'b0, "strobed write before the dirty copy");
    take_tracker(9, 1'b1, io, l);
    if (l != io) fail("fixed line not answered");
    send_dat(9, 1, rand_beat(), `BZ_DAT_SNP_DATA, 1'b1, io);
    send_dat(9, 0, rand_beat(), `BZ_DAT_SNP_DATA, 1'b1, io);
    read_beat(0, io, 0, 1'b0, "merged beat 0");
    read_beat(0, io, 1, 1'b0, "merged beat 1");
    check_count("set-aside line kept");
    // the line is used again after a clear, without a dirty copy
    clear_io(io);
    send_io_write(io, 0, rand_beat(), 32'h0000_00f0);
    read_beat(0, io, 0, 1'b0, "strobes of a reused line");
    read_beat(0, io, 1, 1'b0, "empty half of a reused line");
  endtask

  task automatic t_fill_and_dirty();
    int a;
    int b;
    // a fill before the dirty copy is replaced, one after it is dropped
    take_tracker(11, 1'b0, 0, a);
    send_fill(a, 0, rand_beat());
    send_dat(11, 0, rand_beat(), `BZ_DAT_SNP_DATA, 1'b1, a);
    send_dat(11, 1, rand_beat(), `BZ_DAT_SNP_DATA, 1'b1, a);
    send_fill(a, 1, rand_beat());
    read_beat(2, a, 0, 1'b0, "dirty over fill");
    read_beat(2, a, 1, 1'b0, "fill after dirty");
    // operand flits raise the event only, unknown home ids are dropped
    send_dat(11, 0, rand_beat(), `BZ_DAT_ATOMIC_DATA, 1'b1, a);
    send_dat(40, 0, rand_beat(), `BZ_DAT_WB_DATA, 1'b0, 0);
    read_beat(2, a, 0, 1'b0, "line kept after operand");
    // atomic result written under its strobes
    send_atomic_write(a, 1, rand_beat(), 32'h0000_00ff);
    read_beat(2, a, 1, 1'b0, "atomic result");
    read_beat(0, a, 0, 1'b0, "atomic line to memory, beat 0");
    read_beat(0, a, 1, 1'b1, "atomic line to memory, beat 1");
    check_count("released with the write");
    // an i/o read of a pool line and its return to the pool
    take_tracker(12, 1'b0, 0, b);
    send_fill(b, 1, rand_beat());
    send_fill(b, 0, rand_beat());
    read_beat(1, b, 0, 1'b0, "i/o read beat 0");
    read_beat(1, b, 1, 1'b0, "i/o read beat 1");
    return_line(b, 2);
    check_count("returned by the i/o port");
  endtask

  task automatic t_dat_stage();
    int a;
    beat_t d[2];
    take_tracker(13, 1'b0, 0, a);

    // a dirty beat and a fill of the same half offered in one cycle
    fork
      send_fill(a, 0, rand_beat());
      send_dat(13, 0, rand_beat(), `BZ_DAT_WB_DATA, 1'b1, a);
    join
    read_beat(2, a, 0, 1'b0, "dirty and fill of one half at once");

    // the last writer keeps the grant, so two beats stream one per cycle
    send_dat(13, 1, rand_beat(), `BZ_DAT_WB_DATA, 1'b1, a);
    d[0] = rand_beat();
    d[1] = rand_beat();
    @(negedge clk);
    for (int b = 0; b < 2; b++) begin
      dat_valid = 1'b1;
      dat_flit = '0;
      dat_flit[`BZ_DAT_OP] = `BZ_DAT_WB_DATA;
      dat_flit[`BZ_DAT_HID] = 7'd13;
      dat_flit[`BZ_DAT_BEAT] = b[0];
      dat_flit[`BZ_DAT_LAST] = b[0];
      dat_flit[`BZ_DAT_DATA] = d[b];
      if (!dat_ready) fail($sformatf("stream not taken at beat %0d", b));
      @(posedge clk);
      ref_write(a, b, d[b], '1, B_DIRTY);
      @(negedge clk);
      if (dat_evt_valid != (b == 1))
        fail($sformatf("event one cycle early or late at beat %0d", b));
    end
    dat_valid = 1'b0;
    if (!dat_evt_valid || dat_evt_last != 1'b0 || dat_evt_data0 != d[0][127:0])
      fail("event of beat 0 two cycles after its transfer");
    @(negedge clk);
    if (!dat_evt_valid || dat_evt_last != 1'b1 || dat_evt_data0 != d[1][127:0])
      fail("event of beat 1 two cycles after its transfer");

    // a read in the cycle after the event returns the new data
    read_beat(2, a, 1, 1'b0, "read right after the last event");
    read_beat(0, a, 0, 1'b0, "streamed beat 0 to memory");
    read_beat(0, a, 1, 1'b1, "streamed beat 1 to memory");
    check_count("streamed line released");
  endtask

  task automatic t_owner_moves();
    int io = IO_BASE + 5;
    int l;
    int p;
    // a home id that takes a pool line no longer owns its set-aside line
    clear_io(io);
    take_tracker(20, 1'b1, io, l);
    take_tracker(20, 1'b0, 0, p);
    send_dat(20, 0, rand_beat(), `BZ_DAT_SNP_DATA, 1'b1, p);
    read_beat(0, io, 0, 1'b0, "set-aside line untouched");
    read_beat(2, p, 0, 1'b0, "dirty copy in the pool line");
    return_line(p, 0);
  endtask

  task automatic t_mixed();
    int a;
    int b;
    int io = IO_BASE;
    // the four writers and four readers at once
    take_tracker(30, 1'b0, 0, a);
    take_tracker(31, 1'b0, 0, b);
    clear_io(io);
    fork
      begin
        send_fill(a, 0, rand_beat());
        send_fill(a, 1, rand_beat());
      end
      begin
        send_dat(31, 1, rand_beat(), `BZ_DAT_WB_DATA, 1'b1, b);
        send_dat(31, 0, rand_beat(), `BZ_DAT_WB_DATA, 1'b1, b);
      end
      begin
        for (int k = 0; k < 4; k++) send_io_write(io, k % 2, rand_beat(), strb_t'($urandom));
      end
    join
    fork
      read_out(a);
      read_beat(0, b, 0, 1'b0, "mixed memory read");
      read_beat(1, a, 1, 1'b0, "mixed i/o read");
      read_beat(2, io, 0, 1'b0, "mixed atomic read");
    join
    wait_out();
    return_line(a, 0);
    return_line(b, 1);
    check_count("after mixed traffic");
  endtask


  // random traffic: workers on their own lines share every port
  semaphore port_lock[11];
  bit random_stall = 1'b0;

  localparam int P_TAKE_DB_LINE = 0;
  localparam int P_RECALL_DB_LINE = 1;
  localparam int P_DAT = 2;
  localparam int P_FILL = 3;
  localparam int P_IO_WRITE = 4;
  localparam int P_ATOMIC_WRITE = 5;
  localparam int P_BUFFER_READ = 6;
  localparam int P_IO_READ = 7;
  localparam int P_ATOMIC_READ = 8;
  localparam int P_SEND_DATA = 9;
  localparam int P_REL = 10;

  always @(negedge clk) begin
    if (random_stall) m_dat_ready = $urandom_range(9) < 6;
  end

  task automatic lock(int p);
    port_lock[p].get(1);
  endtask

  task automatic unlock(int p);
    port_lock[p].put(1);
  endtask

  task automatic random_reads(int line);
    repeat ($urandom_range(
        3
    )) begin
      automatic int port = $urandom_range(2);
      automatic int beat = $urandom_range(1);
      lock(P_BUFFER_READ + port);
      read_beat(port, line, beat, 1'b0, "random read");
      unlock(P_BUFFER_READ + port);
    end
  endtask

  task automatic pool_worker(int hid, int rounds);
    repeat (rounds) begin
      int l;
      int order = $urandom_range(3);
      lock(P_TAKE_DB_LINE);
      take_tracker(hid, 1'b0, 0, l);
      unlock(P_TAKE_DB_LINE);
      for (int b = 0; b < 2; b++) begin
        automatic int beat = (order[0]) ? 1 - b : b;
        if (order[1] || b == 0) begin
          lock(P_FILL);
          send_fill(l, beat, rand_beat());
          unlock(P_FILL);
        end
        if (!order[1] || $urandom_range(1) != 0) begin
          lock(P_DAT);
          send_dat(hid, beat, rand_beat(), `BZ_DAT_SNP_DATA, 1'b1, l);
          unlock(P_DAT);
        end
      end
      random_reads(l);
      if ($urandom_range(1) != 0) begin
        lock(P_ATOMIC_WRITE);
        send_atomic_write(l, $urandom_range(1), rand_beat(), strb_t'($urandom));
        unlock(P_ATOMIC_WRITE);
      end
      if ($urandom_range(1) != 0) begin
        lock(P_SEND_DATA);
        read_out(l);
        unlock(P_SEND_DATA);
      end
      random_reads(l);
      case ($urandom_range(
          2
      ))
        0: begin
          lock(P_BUFFER_READ);
          read_beat(0, l, 0, 1'b0, "random write-out");
          read_beat(0, l, 1, 1'b1, "random write-out with release");
          unlock(P_BUFFER_READ);
        end
        1: begin
          lock(P_REL);
          return_line(l, 0);
          unlock(P_REL);
        end
        default: begin
          lock(P_REL);
          return_line(l, 2);
          unlock(P_REL);
        end
      endcase
    end
  endtask

  task automatic recall_worker(int hid, int rounds);
    repeat (rounds) begin
      int l;
      lock(P_RECALL_DB_LINE);
      take_recall(hid, l);
      unlock(P_RECALL_DB_LINE);
      for (int b = 0; b < 2; b++) begin
        lock(P_DAT);
        send_dat(hid, 1 - b, rand_beat(), `BZ_DAT_SNP_DATA, 1'b1, l);
        unlock(P_DAT);
      end
      lock(P_BUFFER_READ);
      read_beat(0, l, 0, 1'b0, "recall write-out");
      read_beat(0, l, 1, 1'b1, "recall write-out with release");
      unlock(P_BUFFER_READ);
    end
  endtask

  task automatic io_worker(int hid, int io, int rounds);
    repeat (rounds) begin
      int l;
      clear_io(io);
      repeat ($urandom_range(
          1, 4
      )) begin
        lock(P_IO_WRITE);
        send_io_write(io, $urandom_range(1), rand_beat(), strb_t'($urandom) & strb_t'($urandom));
        unlock(P_IO_WRITE);
      end
      if ($urandom_range(1) != 0) begin
        lock(P_TAKE_DB_LINE);
        take_tracker(hid, 1'b1, io, l);
        unlock(P_TAKE_DB_LINE);
        for (int b = 0; b < 2; b++) begin
          lock(P_DAT);
          send_dat(hid, b, rand_beat(), `BZ_DAT_SNP_DATA, 1'b1, io);
          unlock(P_DAT);
        end
      end
      lock(P_BUFFER_READ);
      read_beat(0, io, 0, 1'b0, "i/o write-out beat 0");
      read_beat(0, io, 1, 1'b0, "i/o write-out beat 1");
      unlock(P_BUFFER_READ);
    end
  endtask

  task automatic t_random();
    for (int p = 0; p < 11; p++) port_lock[p] = new(1);
    random_stall = 1'b1;
    fork
      pool_worker(40, 40);
      pool_worker(41, 40);
      pool_worker(42, 40);
      recall_worker(`BZ_TRK_N + 3, 30);
      recall_worker(`BZ_TRK_N + 4, 30);
      io_worker(43, IO_BASE + 1, 30);
      io_worker(44, IO_BASE + 6, 30);
    join
    random_stall = 1'b0;
    m_dat_ready  = 1'b1;
    wait_out();
    check_count("after random traffic");
  endtask

  initial begin
    int e;
    int seed;
    seed = 20261221;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    for (int l = 0; l < LINES; l++) begin
      ref_free[l] = l < POOL;
      ref_clear(l);
    end
    ref_free_count = POOL;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    e = errors;
    t_pool();
    report("pool: reservations, the recall line, releases and the free count", e);
    e = errors;
    t_release_waits();
    report("release_waits: a release waits for queued read-outs", e);
    e = errors;
    t_release_with_readout();
    report("release_with_readout: a release in the cycle of a read-out of its line", e);
    e = errors;
    t_recall_reuse();
    report("recall_reuse: a recall id takes a line while its last one awaits its memory write", e);
    e = errors;
    t_io_merge();
    report("io_merge: strobed I/O beats, dirty copy merged under the mask, strobes", e);
    e = errors;
    t_fill_and_dirty();
    report("fill_and_dirty: dirty data over memory data, operands, atomic and I/O reads", e);
    e = errors;
    t_dat_stage();
    report("dat_stage: the inbound register, a fill in the same cycle, a stream", e);
    e = errors;
    t_owner_moves();
    report("owner_moves: a new reservation ends the set-aside ownership", e);
    e = errors;
    t_mixed();
    report("mixed: every writer and reader at once", e);
    e = errors;
    t_random();
    report("random: pool, recall and set-aside lines on shared ports, stalled egress", e);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "data buffer unit test failed");
    $finish;
  end

  initial begin
    #(10_000_000);
    $display("FAIL global time-out");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "time-out");
  end

endmodule
