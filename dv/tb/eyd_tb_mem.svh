// ============================================================================
// eyd_tb_mem.svh : AXI4 memory model of one slice channel
// ============================================================================

class eyd_tb_mem;
  typedef struct {
    int              id;
    longint unsigned addr;
    longint unsigned due;
  } read_t;

  typedef struct {
    int              id;
    longint unsigned addr;
    longint unsigned due;
    bit              error;
    bit [1:0]        resp;
  } resp_t;

  virtual eyd_axi_if         vif;
  int                        slice;
  eyd_tb_sb                  sb;

  // contents and poison kept from WUSER, by line address
  bit                [511:0] data[longint unsigned];
  bit                        poison[longint unsigned];
  int                        writes_open[longint unsigned];

  // timing and faults
  int                        lat_min;
  int                        lat_max;
  int                        write_lat_min;
  int                        write_lat_max;
  int                        read_err_pct;
  int                        write_err_pct;
  int                        stall_pct;
  int                        force_read_err;  // next n reads answer SLVERR
  int                        force_write_err;  // next n writes answer SLVERR
  // {RUSER, RRESP} of beat 1 in 5:3 and of beat 0 in 2:0, one entry per next read
  bit                [  5:0] read_beats_forced                               [$];
  bit                [  1:0] bresp_forced                                    [$];  // of the next writes

  // channel state
  read_t                     reads                                           [$];
  int                        r_index;
  int                        r_beat;
  bit                [  1:0] r_resp;
  bit                        r_user;
  bit                [  5:0] r_forced;  // per-beat response of the read on the channel
  bit                        r_forced_on;
  bit                [511:0] r_line;
  longint unsigned           aw_addr                                         [$];
  int                        aw_id                                           [$];
  bit                [255:0] w_beats                                         [$];
  bit                        w_user                                          [$];
  longint unsigned           w_line_addr                                     [$];
  bit                [511:0] w_lines                                         [$];
  bit                        w_poison                                        [$];
  resp_t                     bq                                              [$];

  // statistics
  longint unsigned           reads_done;
  longint unsigned           writes_done;
  int                        reads_live;
  int                        reads_peak;
  int                        writes_live;  // address and data in, no response yet
  int                        writes_peak;

  function new(virtual eyd_axi_if vif, int slice, eyd_tb_sb sb);
    this.vif = vif;
    this.slice = slice;
    this.sb = sb;
    lat_min = 40;
    lat_max = 160;
    write_lat_min = 10;
    write_lat_max = 60;
    read_err_pct = 0;
    write_err_pct = 0;
    stall_pct = 0;
    force_read_err = 0;
    force_write_err = 0;
    reset_channels();
    reads_done  = 0;
    writes_done = 0;
    reads_peak  = 0;
    writes_peak = 0;
  endfunction

  function void fixed_latency(int cycles);
    lat_min = cycles;
    lat_max = cycles;
  endfunction

  function void reset_channels();
    reads.delete();
    aw_addr.delete();
    aw_id.delete();
    w_beats.delete();
    w_user.delete();
    w_line_addr.delete();
    w_lines.delete();
    w_poison.delete();
    bq.delete();
    writes_open.delete();
    r_index = -1;
    r_beat = 0;
    r_forced_on = 0;
    reads_live = 0;
    writes_live = 0;
  endfunction

  function bit [511:0] read_line(longint unsigned addr);
    if (data.exists(addr >> 6)) return data[addr>>6];
    return initial_line(addr >> 6);
  endfunction

  // ==========================================================================
  // Handshakes seen at the rising edge
  // ==========================================================================

  function void sample ();
    longint unsigned a;
    bit              p;

    if (vif.arvalid && vif.arready) begin
      read_t r;
      a = longint'(vif.araddr);
      if (vif.arlen != 8'(AxiLen) || vif.arsize != 3'd5 || vif.arburst != 2'b01)
        tb_error(
            $sformatf(
            "slice %0d AR len %0d size %0d burst %0d", slice, vif.arlen, vif.arsize, vif.arburst));
      if (writes_open.exists(a >> 6) && writes_open[a>>6] != 0)
        tb_error($sformatf("slice %0d read of line 0x%010h issued while its write is open", slice, a
                 ));
      r.id   = int'(vif.arid);
      r.addr = a;
      r.due  = cycle + longint'($urandom_range(lat_max, lat_min));
      reads.push_back(r);
      reads_live++;
      if (reads_live > reads_peak) reads_peak = reads_live;
      sb.memory(slice, MemAr, a, 0, '0);
    end

    if (vif.rvalid && vif.rready) begin
      if (r_beat == 1) begin
        if (!vif.rlast) tb_error($sformatf("slice %0d rlast missing", slice));
        sb.memory(slice, MemR, reads[r_index].addr,
                  int'(r_resp != 2'b00 || r_user ||
                       (r_forced_on && (r_forced[1] || r_forced[2] || r_forced[4] || r_forced[5]))),
                  r_line);
        reads.delete(r_index);
        r_index = -1;
        r_beat  = 0;
        reads_live--;
        reads_done++;
      end else begin
        r_beat = 1;
      end
    end

    if (vif.awvalid && vif.awready) begin
      if (vif.awlen != 8'(AxiLen) || vif.awsize != 3'd5 || vif.awburst != 2'b01)
        tb_error(
            $sformatf(
            "slice %0d AW len %0d size %0d burst %0d", slice, vif.awlen, vif.awsize, vif.awburst));
      if (vif.awid != '0)
        tb_error($sformatf("slice %0d AWID %0d, writes use ID 0", slice, vif.awid));
      aw_addr.push_back(longint'(vif.awaddr));
      aw_id.push_back(int'(vif.awid));
    end

    if (vif.wvalid && vif.wready) begin
      if (vif.wstrb != '1) tb_error($sformatf("slice %0d WSTRB 0x%08h", slice, vif.wstrb));
      w_beats.push_back(vif.wdata);
      w_user.push_back(vif.wuser);
      if (vif.wlast != (w_beats.size() == 2))
        tb_error($sformatf("slice %0d wlast on beat %0d", slice, w_beats.size()));
      if (w_beats.size() == 2) begin
        if (w_user[0] != w_user[1])
          tb_error($sformatf("slice %0d WUSER differs between the beats of one line", slice));
        w_lines.push_back({w_beats[1], w_beats[0]});
        w_poison.push_back(w_user[0] | w_user[1]);
        w_beats.delete();
        w_user.delete();
      end
    end

    // a write is complete once its address and both beats are in
    while (aw_addr.size() != 0 && w_lines.size() != 0) begin
      resp_t         b;
      bit    [511:0] line;
      a = aw_addr.pop_front();
      line = w_lines.pop_front();
      p = w_poison.pop_front();
      b.id = aw_id.pop_front();
      b.addr = a;
      b.due = cycle + longint'($urandom_range(write_lat_max, write_lat_min));
      b.error = (write_err_pct != 0 && $urandom_range(99) < write_err_pct) || force_write_err != 0;
      if (force_write_err != 0) force_write_err--;
      b.resp = b.error ? 2'b10 : 2'b00;
      if (bresp_forced.size() != 0) begin
        b.resp  = bresp_forced.pop_front();
        b.error = b.resp[1];
      end
      if (!b.error) begin
        data[a>>6]   = line;
        poison[a>>6] = p;
      end
      if (!writes_open.exists(a >> 6)) writes_open[a>>6] = 0;
      writes_open[a>>6]++;
      writes_live++;
      if (writes_live > writes_peak) writes_peak = writes_live;
      bq.push_back(b);
      sb.memory(slice, MemW, a, int'(p), line);
    end

    if (vif.bvalid && vif.bready) begin
      resp_t b;
      b = bq.pop_front();
      writes_open[b.addr>>6]--;
      writes_live--;
      writes_done++;
      sb.memory(slice, MemB, b.addr, int'(b.error), '0);
    end
  endfunction

  // ==========================================================================
  // Outputs driven at the falling edge
  // ==========================================================================

  function void drive();
    vif.arready = !(stall_pct != 0 && $urandom_range(99) < stall_pct);
    vif.awready = !(stall_pct != 0 && $urandom_range(99) < stall_pct);
    vif.wready  = !(stall_pct != 0 && $urandom_range(99) < stall_pct);

    // reads return out of order across IDs, in order within one ID
    if (r_index < 0) begin
      int candidates[$];
      foreach (reads[i]) begin
        bit older;
        older = 0;
        for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) older = 1;
        if (!older && reads[i].due <= cycle) candidates.push_back(i);
      end
      if (candidates.size() != 0) begin
        r_index = candidates[$urandom_range(candidates.size()-1)];
        r_beat  = 0;
        r_line  = read_line(reads[r_index].addr);
        r_user  = poison.exists(reads[r_index].addr >> 6) ? poison[reads[r_index].addr>>6] : 1'b0;
        r_resp  = 2'b00;
        if ((read_err_pct != 0 && $urandom_range(99) < read_err_pct) || force_read_err != 0)
          r_resp = 2'b10;
        if (force_read_err != 0) force_read_err--;
        r_forced_on = read_beats_forced.size() != 0;
        if (r_forced_on) r_forced = read_beats_forced.pop_front();
      end
    end
    vif.rvalid = r_index >= 0;
    vif.rid    = r_index >= 0 ? AxiIdW'(reads[r_index].id) : '0;
    vif.rdata  = r_line[256*r_beat+:256];
    vif.rresp  = r_forced_on ? r_forced[3*r_beat+:2] : r_resp;
    vif.ruser  = r_forced_on ? r_forced[3*r_beat+2] | r_user : r_user;
    vif.rlast  = r_beat == 1;

    vif.bvalid = bq.size() != 0 && bq[0].due <= cycle;
    vif.bid    = bq.size() != 0 ? AxiIdW'(bq[0].id) : '0;
    vif.bresp  = bq.size() != 0 ? bq[0].resp : 2'b00;
  endfunction

  task run();
    vif.arready = 1'b0;
    vif.awready = 1'b0;
    vif.wready  = 1'b0;
    vif.rvalid  = 1'b0;
    vif.bvalid  = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        reset_channels();
      end else begin
        sample ();
      end
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        vif.rvalid  = 1'b0;
        vif.bvalid  = 1'b0;
        vif.arready = 1'b0;
        vif.awready = 1'b0;
        vif.wready  = 1'b0;
      end else begin
        drive();
      end
    end
  endtask
endclass
