`include "bz_defs.vh"

module bz_tb_axi_mem (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [ `BZ_HID_W-1:0] awid,
    input  logic [  `BZ_PA_W-1:0] awaddr,
    input  logic [           7:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [`BZ_DATA_W-1:0] wdata,
    input  logic [`BZ_STRB_W-1:0] wstrb,
    input  logic                  wlast,
    input  logic                  wvalid,
    output logic                  wready,
    output logic [ `BZ_HID_W-1:0] bid,
    output logic [           1:0] bresp,
    output logic                  bvalid,
    input  logic                  bready,
    input  logic [ `BZ_HID_W-1:0] arid,
    input  logic [  `BZ_PA_W-1:0] araddr,
    input  logic [           7:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic                  arvalid,
    output logic                  arready,
    output logic [ `BZ_HID_W-1:0] rid,
    output logic [`BZ_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,
    output logic                  rvalid,
    input  logic                  rready
);

  import bz_tb_cfg_pkg::*;

  typedef struct {
    logic [`BZ_HID_W-1:0] id;
    logic [39:0]          la;
    logic [511:0]         data;
    bit                   err;
    int                   err_beat;
    longint               due;
  } read_t;

  typedef struct {
    logic [`BZ_HID_W-1:0] id;
    logic [39:0]          la;
  } write_addr_t;

  typedef struct {
    logic [`BZ_DATA_W-1:0] data;
    logic [`BZ_STRB_W-1:0] strb;
    bit                    last;
  } write_beat_t;

  typedef struct {
    logic [`BZ_HID_W-1:0] id;
    logic [39:0]          la;
    bit                   err;
    longint               due;
  } resp_t;

  read_t       read_q  [$];
  write_addr_t aw_q    [$];
  write_beat_t w_q     [$];
  resp_t       b_q     [$];
  int          write_pending[logic [39:0]];
  int          r_index;
  int          r_beat;
  int          b_index;

  function automatic void check_burst(string ch, logic [`BZ_PA_W-1:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    if (len != `BZ_AXI_LEN_LINE || size != `BZ_AXI_SIZE_32B || burst != `BZ_AXI_BURST_INCR)
      tb_error($sformatf("memory %s burst len %0d size %0d burst %0d", ch, len, size, burst));
    if (addr[`BZ_OFF_W-1:0] != 0)
      tb_error($sformatf("memory %s address %h not line aligned", ch, addr));
    if (slice_of(addr[`BZ_PA_W-1:`BZ_OFF_W]) != slice_id)
      tb_error($sformatf("memory %s address %h belongs to another slice", ch, addr));
  endfunction

  function automatic longint read_latency();
    if (mem_fixed) return longint'(mem_latency);
    return longint'(mem_lat_min) + longint'(rnd(mem_lat_max - mem_lat_min + 1, RNG_MEM));
  endfunction

  // oldest entry of its id that is due, chosen at random among ids
  function automatic int pick_read();
    int candidates[$];
    for (int i = 0; i < read_q.size(); i++) begin
      bit older;
      older = 0;
      for (int j = 0; j < i; j++) if (read_q[j].id == read_q[i].id) older = 1;
      if (!older && read_q[i].due <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    if (mem_fixed) return candidates[0];
    return candidates[rnd(candidates.size(), RNG_MEM)];
  endfunction

  function automatic int pick_resp();
    int candidates[$];
    for (int i = 0; i < b_q.size(); i++) begin
      bit older;
      older = 0;
      for (int j = 0; j < i; j++) if (b_q[j].id == b_q[i].id) older = 1;
      if (!older && b_q[i].due <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    if (mem_fixed) return candidates[0];
    return candidates[rnd(candidates.size(), RNG_MEM)];
  endfunction

  function automatic void reset_all();
    read_q.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    write_pending.delete();
    r_index = -1;
    r_beat  = 0;
    b_index = -1;
  endfunction

  initial reset_all();

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_all();
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      rlast   <= 1'b0;
    end else begin
      // read address
      if (arvalid && arready) begin
        read_t rd;
        logic [39:0] la;
        check_burst("read", araddr, arlen, arsize, arburst);
        la = araddr[`BZ_PA_W-1:`BZ_OFF_W];
        if (write_pending.exists(la))
          tb_error($sformatf("memory read of %h while a write to it is pending", la));
        rd.id   = arid;
        rd.la   = la;
        rd.data = mem_line(la);
        rd.err  = err_line.exists(la);
        rd.err_beat = err_beat.exists(la) ? err_beat[la] : -1;
        rd.due  = cycle + read_latency() - 1;
        read_q.push_back(rd);
        mem_reads++;
      end

      // write address and data
      if (awvalid && awready) begin
        write_addr_t wa;
        check_burst("write", awaddr, awlen, awsize, awburst);
        wa.id = awid;
        wa.la = awaddr[`BZ_PA_W-1:`BZ_OFF_W];
        if (write_pending.exists(wa.la))
          tb_error($sformatf("memory write of %h while a write to it is pending", wa.la));
        write_pending[wa.la] = 1;
        aw_q.push_back(wa);
      end
      if (wvalid && wready) begin
        write_beat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        w_q.push_back(beat);
      end
      if (aw_q.size() > 0 && w_q.size() >= 2) begin
        logic [511:0] line;
        resp_t rsp;
        if (w_q[0].last || !w_q[1].last) tb_error("memory write burst with wrong wlast");
        line = mem_line(aw_q[0].la);
        for (int b = 0; b < 2; b++)
        for (int i = 0; i < `BZ_STRB_W; i++)
        if (w_q[b].strb[i]) line[b*256+i*8+:8] = w_q[b].data[i*8+:8];
        rsp.id  = aw_q[0].id;
        rsp.la  = aw_q[0].la;
        rsp.err = err_line.exists(aw_q[0].la);
        rsp.due = cycle + (mem_fixed ? longint'(mem_write_latency) : 1 + longint'(rnd(mem_write_latency, RNG_MEM)));
        if (!rsp.err) mem[aw_q[0].la] = line;
        b_q.push_back(rsp);
        void'(aw_q.pop_front());
        void'(w_q.pop_front());
        void'(w_q.pop_front());
        mem_writes++;
      end

      // read data
      if (rvalid && rready) begin
        if (r_beat == 1) begin
          read_q.delete(r_index);
          r_index = -1;
          r_beat  = 0;
        end else begin
          r_beat = 1;
        end
      end
      if (r_index < 0 && (mem_fixed || !chance(mem_bp_pct, RNG_MEM))) begin
        r_index = pick_read();
        r_beat  = 0;
      end
      if (r_index >= 0) begin
        rvalid <= 1'b1;
        rid    <= read_q[r_index].id;
        rdata  <= r_beat == 1 ? read_q[r_index].data[511:256] : read_q[r_index].data[255:0];
        rresp  <= read_q[r_index].err || read_q[r_index].err_beat == r_beat ? `BZ_AXI_RESP_SLVERR : `BZ_AXI_RESP_OKAY;
        rlast  <= r_beat == 1;
      end else begin
        rvalid <= 1'b0;
        rlast  <= 1'b0;
      end

      // write response
      if (bvalid && bready) begin
        write_pending.delete(b_q[b_index].la);
        b_q.delete(b_index);
        b_index = -1;
      end
      if (b_index < 0 && (mem_fixed || !chance(mem_bp_pct, RNG_MEM))) b_index = pick_resp();
      if (b_index >= 0) begin
        bvalid <= 1'b1;
        bid    <= b_q[b_index].id;
        bresp  <= b_q[b_index].err ? `BZ_AXI_RESP_SLVERR : `BZ_AXI_RESP_OKAY;
      end else begin
        bvalid <= 1'b0;
      end

      // ready backpressure
      awready <= mem_fixed || !chance(mem_bp_pct, RNG_MEM);
      wready  <= mem_fixed || !chance(mem_bp_pct, RNG_MEM);
      arready <= mem_fixed || !chance(mem_bp_pct, RNG_MEM);
    end
  end

endmodule
