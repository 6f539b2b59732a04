// ============================================================================
// eyd_tb_latency.svh : completion time of conforming agents' requests
// ============================================================================

// A request is live from the handshake of its header on req up to the
// handshake of the last beat of its Data response, error response or
// Put-Ack. Requests of agents that are unfenced and send no bad traffic are
// watched, and one that stays live longer than the limit fails the test,
// while still open or at its end.
class eyd_tb_latency;
  typedef struct {
    longint unsigned header;
    longint unsigned addr;
    int              opcode;
    bit              late;
  } open_t;

  virtual eyd_beat_if clk_vif;
  eyd_tb_sb           sb;
  eyd_tb_agent        agent                              [NumAgents];
  bit                 enabled;
  longint unsigned    limit;
  open_t              open[int];  // by agent * 256 + tid
  longint unsigned    requests;
  longint unsigned    longest;
  string              longest_text;

  function new(virtual eyd_beat_if clk_vif, eyd_tb_sb sb);
    this.clk_vif = clk_vif;
    this.sb = sb;
    enabled = 0;
    limit = 4000;
    requests = 0;
    longest = 0;
    longest_text = "none";
  endfunction

  function bit conforming(int a);
    eyd_tb_agent g;
    g = agent[a];
    return !g.expect_errors && g.pct_fault == 0 && g.pct_silence == 0 && g.force_fault < 0 &&
        !g.silent && !sb.fences[a] && !sb.fence_expected[a] && !sb.fence_pending[a];
  endfunction

  function string describe(int a, open_t o);
    return $sformatf("agent %0d %s 0x%010h", a, op_name(o.opcode), o.addr);
  endfunction

  // every whole message of the req, rsp_out and fwd planes
  function void observe(int plane, int port, eyd_tb_msg m);
    int    key;
    int    op;
    open_t o;
    if (!enabled) return;
    key = port * 256 + int'(m.hdr.tid);
    op  = int'(m.hdr.opcode);
    if (plane == PlReq) begin
      if (!conforming(port) || m.bad_parity) return;
      o.header = m.stamp;
      o.addr = m.addr();
      o.opcode = op;
      o.late = 0;
      open[key] = o;
      requests++;
    end else if (open.exists(key)) begin
      o = open[key];
      if (plane == PlRspOut && (op == OP_ERR_RSP || op == OP_DATA_RSP &&
                                (o.opcode == OP_GETS || o.opcode == OP_GETM)) ||
          plane == PlFwd && op == OP_PUT_ACK && (o.opcode == OP_PUTS || o.opcode == OP_PUTM))
        close(port, key, m.last_stamp);
    end
  endfunction

  function void close(int a, int key, longint unsigned last);
    longint unsigned took;
    open_t           o;
    o = open[key];
    open.delete(key);
    took = last - o.header;
    if (took > longest) begin
      longest = took;
      longest_text = describe(a, o);
    end
    if (took > limit && !o.late)
      tb_error($sformatf("%s completed after %0d cycles, limit %0d", describe(a, o), took, limit));
  endfunction

  // open requests past the limit, and none across a reset
  task run();
    int dropped[$];
    forever begin
      @(negedge clk_vif.clk);
      if (!clk_vif.rst_n) begin
        open.delete();
        continue;
      end
      dropped.delete();
      foreach (open[key]) begin
        int a;
        a = key / 256;
        if (!conforming(a)) begin
          dropped.push_back(key);
        end else if (!open[key].late && cycle - open[key].header > limit) begin
          open[key].late = 1;
          tb_error($sformatf(
                   "%s still open after %0d cycles, limit %0d",
                   describe(
                       a, open[key]
                   ),
                   cycle - open[key].header,
                   limit
                   ));
        end
      end
      foreach (dropped[i]) open.delete(dropped[i]);
    end
  endtask
endclass
