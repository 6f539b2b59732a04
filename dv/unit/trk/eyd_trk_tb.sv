// ============================================================================
// eyd_trk_tb.sv : tracker file unit testbench with reference model
// ============================================================================

module eyd_trk_tb;
  import eyd_pkg::*;

  localparam logic [SliceW-1:0] SliceId = 2'd2;
  localparam int unsigned Sets = SetsFull;
  localparam int NumLines = 24;
  localparam int NumPoolSets = 8;
  localparam int QueueLimit = 800;
  localparam int AgeLimit = 2;
  localparam int QueueTakes = NumTrackers * (AgeLimit + 1) - 1;
  localparam int StreamLive = 56;
  localparam int DrainLimit = 30000;
  localparam int NumUnexpected = 8;

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================

  logic clk;
  logic rst_n;
  cfg_t cfg;

  initial clk = 1'b0;
  always #5 clk = !clk;

  eyd_trk_if trk (
      .clk  (clk),
      .rst_n(rst_n)
  );

  eyd_err_if err (
      .clk  (clk),
      .rst_n(rst_n)
  );

  err_inc_t err_count;
  logic     err_lost;

  eyd_trk_file #(
      .Sets   (Sets),
      .SliceId(SliceId)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .trk      (trk),
      .err      (err),
      .err_count(err_count),
      .err_lost (err_lost)
  );

  // ==========================================================================
  // Reference model state
  // ==========================================================================

  typedef enum int {
    M_FREE,
    M_RUN,
    M_CHAIN,
    M_PSET,
    M_PRES,
    M_WAIT,
    M_WFILL,
    M_RQ,
    M_CQ
  } mstate_e;

  mstate_e                   m_st        [NumTrackers];
  mstate_e                   st0         [NumTrackers];
  op_t                       m_op        [NumTrackers];
  int                        m_li        [NumTrackers];
  bit                        m_masked    [NumTrackers];
  bit        [NumAgents-1:0] m_pend      [NumTrackers];
  bit        [NumAgents-1:0] m_miss      [NumTrackers];
  bit                        m_ownv      [NumTrackers];
  bit        [   AgentW-1:0] m_own       [NumTrackers];
  int                        m_expire    [NumTrackers];
  bit                        m_run       [NumTrackers];
  bit                        run0        [NumTrackers];
  int                        m_wait_at   [NumTrackers];
  bit                        m_dv        [NumTrackers];
  bit                        m_whole     [NumTrackers];
  bit                        m_dd        [NumTrackers];
  bit                        m_dp        [NumTrackers];
  bit                        m_wayv      [NumTrackers];
  bit        [     SetW-1:0] m_set       [NumTrackers];
  bit        [     WayW-1:0] m_way       [NumTrackers];
  resource_e                 m_res       [NumTrackers];
  bit                        m_seen_set  [NumTrackers];
  bit        [          3:0] m_seen_res  [NumTrackers];
  int                        m_qcyc      [NumTrackers];
  bit                        m_cmpl_op   [NumTrackers];
  bit        [LineBytes-1:0] m_mask      [NumTrackers];
  bit                        m_maskk     [NumTrackers];
  bit                        m_tmo       [NumTrackers];
  bit        [NumAgents-1:0] m_tmo_agents[NumTrackers];
  bit                        m_vic       [NumTrackers];
  bit        [          7:0] m_lb        [NumTrackers] [LineBytes];
  bit                        m_lbk       [NumTrackers] [LineBytes];
  bit                        m_lbf       [NumTrackers] [LineBytes];
  int                        chain       [   NumLines] [        $];

  logic      [LineAddrW-1:0] lines       [   NumLines];
  logic      [     SetW-1:0] pool_sets   [NumPoolSets];

  // ==========================================================================
  // Stimulus state
  // ==========================================================================

  typedef struct {
    int id;
    int due;
  } pipe_t;

  typedef struct {
    int   due;
    msg_t msg;
  } sched_t;

  typedef struct {
    int due;
    int id;
  } fill_t;

  typedef struct {
    int due;
    int agent;
  } fence_t;

  pipe_t                       pipe          [        $];
  sched_t                      rsched        [        $];
  fill_t                       fills         [        $];
  fill_t                       sends         [        $];
  fence_t                      fence_set     [        $];
  err_event_t                  err_q         [        $];

  int                          cycle;

  // counts and lost records expected at the tracker file outputs, by cycle
  int                          exp_tmo_count [int];
  int                          exp_unexp_count[int];
  int                          exp_fenced_count[int];
  int                          exp_lost      [int];
  int                          seed;
  int                          cycles;
  bit                          drain;
  bit                          failed;
  string                       fail_reason;
  int                          errors;
  int                          trace_from;
  int                          trace_to;

  // inputs of the previous cycle, seen by the DUT one cycle late
  bit                          p_upd_valid;
  int                          p_upd_id;
  trk_action_e                 p_upd_action;
  resource_e                   p_upd_res;
  bit          [NumAgents-1:0] p_upd_pend;
  bit                          p_upd_ownv;
  bit          [   AgentW-1:0] p_upd_own;
  bit          [     SetW-1:0] p_upd_set;
  bit          [     WayW-1:0] p_upd_way;
  bit                          p_vic_valid;
  int                          p_vic_id;
  op_t                         p_vic_op;
  bit          [NumAgents-1:0] p_vic_pend;
  bit                          p_vic_ownv;
  bit          [   AgentW-1:0] p_vic_own;
  bit          [     SetW-1:0] p_vic_set;
  bit          [     WayW-1:0] p_vic_way;
  bit                          p_fill_valid;
  int                          p_fill_id;
  bit                          p_sent_valid;
  int                          p_sent_id;
  bit                          p_rsp_valid;
  msg_t                        p_rsp;
  bit                          p_rd_valid;
  int                          p_rd_id;
  bit          [          7:0] e_lb          [LineBytes];
  bit                          e_lbk         [LineBytes];
  bit                          e_lbf         [LineBytes];
  bit          [LineBytes-1:0] e_mask;
  bit                          e_maskk;
  bit                          e_whole;
  bit                          c_whole;
  bit                          c_maskk;
  bit                          c_rd_valid;
  int                          c_rd_id;
  bit          [          7:0] c_lb          [LineBytes];
  bit                          c_lbk         [LineBytes];
  bit                          c_lbf         [LineBytes];
  bit          [LineBytes-1:0] c_mask;
  bit                          p_wake_valid;
  bit                          p_wake_ready;
  bit          [NumAgents-1:0] p_fence;
  bit                          p_cq_any;
  bit                          p_rq_any;
  int                          m_streak;
  int                          m_passed      [NumTrackers];
  int                          longest_replay;
  int                          longest_cmpl;
  bit                          stream;
  bit                          p_exp_load;
  bit          [NumAgents-1:0] exp_fence_req;
  bit                          p_set_ev_valid[        2];
  bit          [     SetW-1:0] p_set_ev      [        2];
  bit          [          3:0] p_res_ev;
  bit                          wake_loaded;
  op_t                         wake_expect;
  bit                          alloc_pending;
  int                          alloc_age;
  int                          wake_low;
  int                          err_low;

  // coverage of the stimulus classes, each must be reached
  int cov_alloc, cov_chained, cov_dup, cov_quota_block, cov_rsv_alloc, cov_claim_block;
  int cov_vic, cov_vic_chain, cov_vic_head_free, cov_alloc_behind_vic;
  int cov_ack, cov_data, cov_data_masked, cov_set_ack, cov_timeout, cov_fence_missing;
  int cov_clean_cmpl, cov_set_wake, cov_set_now, cov_res_wake, cov_res_now, cov_head_wait;
  int cov_chain_wake, cov_wake_stall, cov_two_free, cov_err_stall, cov_bad_parity, cov_err_drop;
  int cov_query_hit, cov_query_retiring, cov_query_own;
  int cov_replay_turn;
  int cov_late_start;
  int cov_set_data_own, cov_set_data_foreign;
  int cov_unexp[NumUnexpected];

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic int rnd(int n);
    return (n <= 1) ? 0 : int'($urandom_range(n - 1, 0));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom_range(999, 0)) < pct;
  endfunction

  task automatic fail(string why);
    if (!failed) fail_reason = why;
    failed = 1'b1;
    errors++;
    $display("[%0d] ERROR %s", cycle, why);
  endtask

  function automatic logic [SetW-1:0] home_set(logic [LineAddrW-1:0] l);
    return set_of({l, LineOffW'(0)}, Sets);
  endfunction

  function automatic int line_index(logic [LineAddrW-1:0] l);
    for (int k = 0; k < NumLines; k++) if (lines[k] == l) return k;
    return -1;
  endfunction

  function automatic bit is_recall(int t);
    return (m_op[t].kind == OPK_MAINT) && (m_op[t].maint_op == MNT_SET_RECALL);
  endfunction

  // Moves a line to slice s by flipping the two address bits just above the
  // set index, so the set index stays as it was.
  localparam int unsigned SliceFlipLo = LineOffW + 2 * ((SetW + 1) / 2);

  function automatic logic [AddrW-1:0] with_slice(logic [AddrW-1:0] addr, logic [SliceW-1:0] s);
    logic [AddrW-1:0] moved;
    moved = addr;
    moved[SliceFlipLo+:SliceW] = addr[SliceFlipLo+:SliceW] ^ slice_of(addr) ^ s;
    return moved;
  endfunction

  function automatic bit is_head(int t);
    return (chain[m_li[t]].size() > 0) && (chain[m_li[t]][0] == t);
  endfunction

  function automatic void chain_remove(int t);
    int k;
    k = m_li[t];
    for (int j = 0; j < chain[k].size(); j++) begin
      if (chain[k][j] == t) begin
        if (j != 0) $display("[%0d] ERROR model frees tracker %0d that is not head", cycle, t);
        chain[k].delete(j);
        return;
      end
    end
  endfunction

  function automatic bit [NumAgents-1:0] fence_now();
    return cfg.fence | trk.fence;
  endfunction

  function automatic int count_source(int s);
    int n;
    n = 0;
    for (int t = 0; t < NumReqTrk; t++) if (m_st[t] != M_FREE && int'(m_op[t].source) == s) n++;
    return n;
  endfunction

  function automatic logic [LineParW-1:0] parity_of(logic [LineW-1:0] d);
    return line_parity(d);
  endfunction

  function automatic logic [LineW-1:0] random_line();
    logic [LineW-1:0] d;
    for (int w = 0; w < LineW / 32; w++) d[32*w+:32] = $urandom;
    return d;
  endfunction

  // byte b stored with parity; the top byte of a group carries a group error
  function automatic void lb_write(int t, logic [LineW-1:0] d, logic [LineParW-1:0] p,
                                   logic [LineBytes-1:0] bytes);
    logic [LineParW-1:0] good;
    good = parity_of(d);
    if (&(bytes | m_mask[t])) m_whole[t] = 1'b1;
    for (int b = 0; b < LineBytes; b++) begin
      if (bytes[b]) begin
        m_lb[t][b]  = d[8*b+:8];
        m_lbk[t][b] = 1'b1;
        m_lbf[t][b] = (b % 4 == 3) ? (p[b/4] ^ good[b/4]) : 1'b0;
      end
    end
  endfunction

  function automatic void model_reset();
    for (int t = 0; t < NumTrackers; t++) begin
      m_st[t]    = M_FREE;
      m_wayv[t]  = 1'b0;
      m_pend[t]  = '0;
      m_miss[t]  = '0;
      m_op[t]    = '0;
      m_li[t]    = 0;
      m_mask[t]  = '0;
      m_maskk[t] = 1'b0;
      m_whole[t] = 1'b0;
      m_vic[t]   = 1'b0;
      m_run[t]   = 1'b0;
      for (int b = 0; b < LineBytes; b++) m_lbk[t][b] = 1'b0;
    end
    for (int k = 0; k < NumLines; k++) chain[k].delete();
    pipe.delete();
    rsched.delete();
    fills.delete();
    sends.delete();
    err_q.delete();
    for (int t = 0; t < NumTrackers; t++) m_tmo[t] = 1'b0;
    p_upd_valid       = 1'b0;
    p_vic_valid       = 1'b0;
    p_fill_valid      = 1'b0;
    p_sent_valid      = 1'b0;
    p_rsp_valid       = 1'b0;
    p_rd_valid        = 1'b0;
    p_wake_valid      = 1'b0;
    p_wake_ready      = 1'b0;
    p_cq_any          = 1'b0;
    p_rq_any          = 1'b0;
    m_streak          = 0;
    for (int t = 0; t < NumTrackers; t++) m_passed[t] = 0;
    p_exp_load        = 1'b0;
    exp_fence_req     = '0;
    wake_loaded       = 1'b0;
    alloc_pending     = 1'b0;
    p_set_ev_valid[0] = 1'b0;
    p_set_ev_valid[1] = 1'b0;
    p_res_ev          = '0;
  endfunction

  // ==========================================================================
  // Expected outputs
  // ==========================================================================

  function automatic op_t expected_wake(int t, bit [NumAgents-1:0] fence_at_take);
    op_t o;
    o           = m_op[t];
    o.trk       = TrkW'(t);
    o.trk_valid = 1'b1;
    if (m_wayv[t]) o.way = m_way[t];
    // a completion that parked comes back as a completion
    if ((m_st[t] == M_CQ) || m_cmpl_op[t]) begin
      o.kind = OPK_COMPLETE;
      o.rsp.timeout = |m_miss[t];
      o.rsp.missing = m_miss[t];
      o.rsp.data_valid = m_dv[t];
      o.rsp.data_dirty = m_dd[t];
      o.rsp.data_poison = m_dp[t];
      o.rsp.requester_fenced = (t < NumReqTrk) && (int'(m_op[t].source) < NumAgents)
                               && fence_at_take[m_op[t].source[AgentW-1:0]];
    end else begin
      o.kind = OPK_REPLAY;
      o.rsp  = '0;
    end
    return o;
  endfunction

  function automatic bit rsv_free(int t);
    return (m_st[t] == M_FREE) && !(p_vic_valid && p_vic_id == t);
  endfunction

  task automatic check_outputs();
    bit [NumAgents-1:0] names;
    bit [  NumWays-1:0] busy;
    int                 live;
    int                 rsv;

    live  = 0;
    names = '0;
    busy  = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (m_st[t] != M_FREE) begin
        live++;
        names |= m_pend[t] | m_miss[t];
        if (t < NumReqTrk && int'(m_op[t].source) < NumAgents)
          names[m_op[t].source[AgentW-1:0]] = 1'b1;
        if (m_wayv[t] && m_set[t] == trk.busy_set) busy[m_way[t]] = 1'b1;
      end
    end
    if (p_vic_valid) begin
      names |= p_vic_pend;
      if (p_vic_set == trk.busy_set) busy[p_vic_way] = 1'b1;
    end
    if (p_upd_valid && (p_upd_action == TRK_WAIT_RSP || p_upd_action == TRK_WAIT_FILL)
        && p_upd_set == trk.busy_set) begin
      busy[p_upd_way] = 1'b1;
    end

    if (int'(trk.live_count) != live)
      fail($sformatf("live_count %0d, model %0d", trk.live_count, live));
    if (trk.names_agent != names) begin
      fail($sformatf("names_agent %03h, model %03h", trk.names_agent, names));
    end
    if (trk.busy_ways != busy) begin
      fail($sformatf("busy_ways set %0d: %04h, model %04h", trk.busy_set, trk.busy_ways, busy));
    end
    if (trk.fence_req != exp_fence_req) begin
      fail($sformatf("fence_req %03h, model %03h", trk.fence_req, exp_fence_req));
    end
    for (int s = 0; s < NumSources; s++) begin
      if (trk.src_full[s] != (count_source(s) >= int'(cfg.quota[s]))) begin
        fail($sformatf(
             "src_full[%0d] %0b, count %0d quota %0d",
             s,
             trk.src_full[s],
             count_source(
                 s
             ),
             cfg.quota[s]
             ));
      end
    end

    rsv = 0;
    for (int t = NumReqTrk; t < NumTrackers; t++) if (rsv_free(t)) rsv++;
    if (trk.vic_avail != (rsv > 0)) fail("vic_avail differs from model");
    if (trk.vic_avail && !rsv_free(int'(trk.vic_id))) fail("vic_id names a busy tracker");

    // last line buffer read, held until the next one as a stalled W needs
    if (p_rd_valid) begin
      logic [LineParW-1:0] par;
      par = '0;
      for (int b = 0; b < LineBytes; b++) begin
        if (e_lbk[b]) begin
          if (trk.lb_rd_data[8*b+:8] != e_lb[b]) begin
            fail($sformatf(
                 "line buffer %0d byte %0d: %02h, model %02h",
                 p_rd_id,
                 b,
                 trk.lb_rd_data[8*b+:8],
                 e_lb[b]
                 ));
            break;
          end
        end
      end
      for (int g = 0; g < LineParW; g++) begin
        bit known;
        bit p;
        known = 1'b1;
        p     = 1'b0;
        for (int b = 4 * g; b < 4 * g + 4; b++) begin
          known &= e_lbk[b];
          p ^= (^e_lb[b]) ^ e_lbf[b];
        end
        if (known && trk.lb_rd_parity[g] != p) begin
          fail($sformatf("line buffer %0d parity group %0d", p_rd_id, g));
        end
      end
      // a failing group of a row written whole joins the read mask
      if (e_whole) begin
        for (int b = 0; b < LineBytes; b++) begin
          if (e_lbf[b - b % 4] ^ e_lbf[b - b % 4 + 1] ^ e_lbf[b - b % 4 + 2] ^ e_lbf[b - b % 4 + 3])
            e_mask[b] = 1'b1;
        end
      end
      if (e_maskk && trk.lb_rd_mask != e_mask) fail($sformatf("line buffer %0d mask", p_rd_id));
    end
  endtask

  // ==========================================================================
  // Model step, one clock cycle
  // ==========================================================================

  bit            set_ev_valid[2];
  bit [SetW-1:0] set_ev      [2];
  bit [     3:0] res_ev;

  function automatic bit set_hit(int t);
    logic [SetW-1:0] s;
    s = home_set(m_op[t].line);
    return (set_ev_valid[0] && set_ev[0] == s) || (set_ev_valid[1] && set_ev[1] == s);
  endfunction

  function automatic bit prev_set_hit(int t);
    logic [SetW-1:0] s;
    s = home_set(m_op[t].line);
    return (p_set_ev_valid[0] && p_set_ev[0] == s) || (p_set_ev_valid[1] && p_set_ev[1] == s);
  endfunction

  function automatic void free_tracker(int t, int slot);
    if (m_wayv[t]) begin
      set_ev_valid[slot] = 1'b1;
      set_ev[slot]       = m_set[t];
    end
    if (t >= NumReqTrk) res_ev[RES_VICTIM_TRK] = 1'b1;
    chain_remove(t);
    m_st[t]  = M_FREE;
    m_vic[t] = 1'b0;
  endfunction

  // a response of a sender fenced in the slice is dropped as fenced
  function automatic err_event_t unexpected_event(msg_t m, bit fenced);
    err_event_t e;
    e              = '0;
    e.cls          = fenced ? ERR_FENCED : ERR_UNEXPECTED;
    e.source       = m.source;
    e.source_valid = 1'b1;
    e.slice        = SliceId;
    e.slice_valid  = 1'b1;
    e.addr         = m.addr;
    e.syndrome     = fenced ? {8'd0, m.opcode} : {m.tid, m.opcode};
    return e;
  endfunction

  function automatic err_event_t timeout_event(int t, int a);
    err_event_t e;
    e              = '0;
    e.cls          = ERR_FWD_TIMEOUT;
    e.source_valid = 1'b1;
    e.source       = SourceW'(a);
    e.slice        = SliceId;
    e.slice_valid  = 1'b1;
    e.addr         = {m_op[t].line, LineOffW'(0)};
    e.syndrome     = 16'({SliceId, TrkW'(t)});
    return e;
  endfunction

  function automatic void expect_at(ref int q[int], input int at, input int n);
    if (q.exists(at)) q[at] += n;
    else q[at] = n;
  endfunction

  function automatic int take_at(ref int q[int], input int at);
    int n;
    n = q.exists(at) ? q[at] : 0;
    if (q.exists(at)) q.delete(at);
    return n;
  endfunction

  // which rule rejects a response, or -1 when it is accepted
  function automatic int classify(msg_t m, bit [NumAgents-1:0] fence_c);
    int t;
    int a;
    t = int'(m.tid[TrkW-1:0]);
    a = int'(m.source);
    if (m.tid[TagIdW-1:TrkW] != SliceId) return 0;
    if (st0[t] != M_WAIT) return 1;
    if (a >= NumAgents) return 5;
    if (!m_pend[t][a] || fence_c[a]) return 2;
    case (m.opcode)
      OP_INV_ACK: begin
        if (is_recall(t)) return 6;
        if (m.addr[AddrW-1:LineOffW] != m_op[t].line) return 4;
        return -1;
      end
      OP_DATA: begin
        if (is_recall(t)) return 6;
        if (m.addr[AddrW-1:LineOffW] != m_op[t].line) return 4;
        if (!(m_ownv[t] && m_own[t] == AgentW'(a))) return 3;
        return -1;
      end
      OP_INV_SET_ACK: return is_recall(t) ? -1 : 6;
      // Inv-Set data of the recalled set goes on to memory and is neither
      // accepted nor unexpected. A line of the same set index that belongs to
      // another slice is outside the recalled set.
      OP_INV_SET_DATA: begin
        if (is_recall(t) && m.addr[LineOffW+:$clog2(Sets)] == m_op[t].line[$clog2(Sets)-1:0]
            && slice_of(m.addr) == SliceId)
          return -3;
        return 7;
      end
      default: return 7;
    endcase
  endfunction

  function automatic int timeout_at();
    return cycle + ((cfg.fwd_timeout == 0) ? 1 : int'(cfg.fwd_timeout));
  endfunction

  // ==========================================================================
  // Victim lookup of the op in P
  // ==========================================================================

  function automatic bit retiring_now(int t);
    return (p_upd_valid && (p_upd_action == TRK_RETIRE) && (p_upd_id == t))
           || (p_fill_valid && (p_fill_id == t));
  endfunction

  // The lookup draws from a stream of its own, so that adding it left the
  // stimulus of every other input as it was for a given seed.
  // With +query_shared it draws from the common stream instead, which shifts
  // every other input and once reached a reserved tracker taken for a
  // maintenance op before any victim had used it.
  int query_seed;
  bit query_shared;

  function automatic int query_rnd(int n);
    if (query_shared) return rnd(n);
    return (n <= 1) ? 0 : int'($unsigned($random(query_seed)) % n);
  endfunction

  function automatic bit query_chance(int per_mille);
    return query_rnd(1000) < per_mille;
  endfunction

  // Mostly the line of a victim tracker, and most often of one that retires
  // in this cycle, since a retiring victim must no longer be seen.
  task automatic drive_vic_query();
    int                   victims[$];
    int                   target;
    logic [LineAddrW-1:0] line;
    target = -1;
    for (int t = NumReqTrk; t < NumTrackers; t++) begin
      if ((m_st[t] != M_FREE) && m_vic[t]) victims.push_back(t);
    end
    if (p_upd_valid && (p_upd_action == TRK_RETIRE) && m_vic[p_upd_id] && query_chance(800)) begin
      target = p_upd_id;
    end else if ((victims.size() != 0) && query_chance(600)) begin
      target = victims[query_rnd(victims.size())];
    end else if (p_vic_valid && query_chance(500)) begin
      target = p_vic_id;
    end
    if (target < 0) line = lines[query_rnd(NumLines)];
    else if (target == p_vic_id && p_vic_valid && m_st[target] == M_FREE) line = p_vic_op.line;
    else line = m_op[target].line;
    trk.vic_query_line      = line;
    trk.vic_query_trk_valid = query_chance(600);
    trk.vic_query_trk       = ((target >= 0) && query_chance(250)) ? TrkW'(target)
                                                                    : TrkW'(query_rnd(NumTrackers));
  endtask

  // Live victim trackers and the one taken in the cycle before count, except
  // the asking op's own tracker and a victim retiring in this cycle.
  task automatic check_vic_query();
    bit want;
    bit own;
    bit retiring;
    want     = 1'b0;
    own      = 1'b0;
    retiring = 1'b0;
    if (p_vic_valid && (p_vic_op.line == trk.vic_query_line)) begin
      if (trk.vic_query_trk_valid && (int'(trk.vic_query_trk) == p_vic_id)) own = 1'b1;
      else want = 1'b1;
    end
    for (int t = NumReqTrk; t < NumTrackers; t++) begin
      if ((m_st[t] != M_FREE) && m_vic[t] && (m_op[t].line == trk.vic_query_line)) begin
        if (retiring_now(t)) retiring = 1'b1;
        else if (trk.vic_query_trk_valid && (int'(trk.vic_query_trk) == t)) own = 1'b1;
        else want = 1'b1;
      end
    end
    if (trk.vic_query_hit != want) begin
      fail($sformatf("vic_query_hit %0b for line %h, model %0b%s", trk.vic_query_hit,
                     trk.vic_query_line, want, retiring ? " (victim retiring)" : ""));
    end
    if (want) cov_query_hit++;
    if (retiring && !want) cov_query_retiring++;
    if (own && !want) cov_query_own++;
  endtask

  task automatic model_step();
    bit [NumAgents-1:0] fence_c;
    bit [NumAgents-1:0] fence_next;
    int                 rsp_class;
    bit                 err_space;
    bit                 queue_any;
    int                 rsp_t;
    int                 nfree;
    int                 freed_line;
    bit                 cq_any;
    bit                 rq_any;

    fence_c    = fence_now();
    fence_next = '0;
    rsp_class  = -2;
    rsp_t      = 0;
    freed_line = -1;

    // op loaded into the wake register last cycle, which must happen whenever
    // the register was free and the model had a tracker queued
    if (p_exp_load && !(trk.wake_valid && (!p_wake_valid || p_wake_ready))) begin
      fail("a queued tracker was not taken into the free wake register");
    end
    if (trk.wake_valid && (!p_wake_valid || p_wake_ready)) begin
      int  t;
      op_t expect_op;
      bit  want_replay;
      t = int'(trk.wake_op.trk);
      if (!(m_st[t] == M_RQ || m_st[t] == M_CQ) || m_qcyc[t] >= cycle - 1) begin
        fail($sformatf(
             "wake for tracker %0d that the model has not queued (state %s)", t, m_st[t].name()));
      end else begin
        // completions first, but a replay after AgeLimit completions in a row
        want_replay = p_rq_any && (!p_cq_any || (m_streak == AgeLimit));
        if (want_replay && m_st[t] != M_RQ) begin
          fail($sformatf("completion of tracker %0d taken after %0d in a row while a replay waited",
                         t, m_streak));
        end
        if (!want_replay && m_st[t] == M_RQ) fail("replay taken while a completion was first");
        if (p_cq_any && m_st[t] == M_RQ) cov_replay_turn++;
        if (m_st[t] == M_RQ) begin
          if (m_passed[t] > longest_replay) longest_replay = m_passed[t];
        end else if (m_passed[t] > longest_cmpl) longest_cmpl = m_passed[t];
        m_streak = (m_st[t] == M_RQ) ? 0 : m_streak + 1;
        for (int o = 0; o < NumTrackers; o++) begin
          if (o != t && (m_st[o] == M_RQ || m_st[o] == M_CQ) && m_qcyc[o] < cycle - 1) m_passed[o]++;
        end
        m_passed[t] = 0;
        expect_op = expected_wake(t, p_fence);
        if (trk.wake_op !== expect_op) begin
          fail($sformatf("wake op of tracker %0d: %h, model %h", t, trk.wake_op, expect_op));
        end
        m_cmpl_op[t]  = m_cmpl_op[t] || (m_st[t] == M_CQ);
        m_st[t]       = M_RUN;
        m_seen_set[t] = prev_set_hit(t);
        m_seen_res[t] = p_res_ev;
        wake_expect   = expect_op;
        wake_loaded   = 1'b1;
      end
    end

    if (!p_rq_any) m_streak = 0;

    check_outputs();
    check_vic_query();

    cq_any    = 1'b0;
    rq_any    = 1'b0;
    queue_any = 1'b0;
    for (int t = 0; t < NumTrackers; t++) begin
      st0[t]  = m_st[t];
      run0[t] = m_run[t];
      if (m_st[t] == M_CQ) cq_any = 1'b1;
      if (m_st[t] == M_RQ) rq_any = 1'b1;
      if (m_st[t] == M_CQ || m_st[t] == M_RQ) queue_any = 1'b1;
    end

    // response presented last cycle, judged on the state at this cycle
    if (p_rsp_valid) begin
      rsp_class = classify(p_rsp, fence_c);
      rsp_t     = int'(p_rsp.tid[TrkW-1:0]);
      if (rsp_class >= 0) cov_unexp[rsp_class]++;
      if (p_rsp.opcode == OP_INV_SET_DATA && rsp_class == -3) cov_set_data_own++;
      if (p_rsp.opcode == OP_INV_SET_DATA && rsp_class == 7 && st0[rsp_t] == M_WAIT
          && is_recall(rsp_t) && slice_of(p_rsp.addr) != SliceId)
        cov_set_data_foreign++;
    end

    // Inv-Set data of the recalled set is passed on to memory in the cycle
    // after it arrives, and nothing else is
    if (trk.set_data_valid != (p_rsp_valid && rsp_class == -3)) begin
      fail($sformatf("set_data_valid %0b, model %0b", trk.set_data_valid,
                     p_rsp_valid && rsp_class == -3));
    end else if (trk.set_data_valid && trk.set_data_line != p_rsp.addr[AddrW-1:LineOffW]) begin
      fail($sformatf("set_data_line %h, model %h", trk.set_data_line,
                     p_rsp.addr[AddrW-1:LineOffW]));
    end

    // counts: every timeout agent three cycles and every unexpected response
    // two cycles after the event, nothing in other classes
    begin
      int want_tmo;
      int want_unexp;
      int want_fenced;
      int want_lost;
      want_tmo    = take_at(exp_tmo_count, cycle);
      want_unexp  = take_at(exp_unexp_count, cycle);
      want_fenced = take_at(exp_fenced_count, cycle);
      want_lost  = take_at(exp_lost, cycle);
      for (int c = 0; c < NumErrClasses; c++) begin
        int want;
        want = (c == int'(ERR_FWD_TIMEOUT)) ? want_tmo :
            (c == int'(ERR_UNEXPECTED)) ? want_unexp :
            (c == int'(ERR_FENCED)) ? want_fenced : 0;
        if (int'(err_count[c]) != want) begin
          fail($sformatf("count of class %0d is %0d, model %0d", c, err_count[c], want));
        end
      end
      if (err_lost != (want_lost != 0)) begin
        fail($sformatf("lost record %0b, model %0b", err_lost, want_lost != 0));
      end
    end

    // record register: an unexpected response goes first and its record is
    // lost when the register is still full, a timeout record waits in its
    // tracker and leaves one agent at a time
    err_space = (err_q.size() == 0) || (err.valid && err.ready);
    if (err.valid != (err_q.size() > 0)) fail("err.valid differs from model");
    else if (err.valid && err.ev != err_q[0]) begin
      fail($sformatf("error event %s, model %s", err.ev.cls.name(), err_q[0].cls.name()));
    end
    if (err.valid && err.ready) void'(err_q.pop_front());
    if (rsp_class >= 0) begin
      bit sender_fenced;
      sender_fenced = (int'(p_rsp.source) < NumAgents) && fence_c[p_rsp.source[AgentW-1:0]];
      if (sender_fenced) expect_at(exp_fenced_count, cycle + 2, 1);
      else expect_at(exp_unexp_count, cycle + 2, 1);
      if (err_space) begin
        err_q.push_back(unexpected_event(p_rsp, sender_fenced));
      end else begin
        cov_err_drop++;
        expect_at(exp_lost, cycle + 1, 1);
      end
    end else if (err_space) begin
      for (int t = 0; t < NumTrackers; t++) begin
        if (m_tmo[t]) begin
          int a;
          a = 0;
          for (int k = NumAgents - 1; k >= 0; k--) if (m_tmo_agents[t][k]) a = k;
          err_q.push_back(timeout_event(t, a));
          m_tmo_agents[t][a] = 1'b0;
          if (m_tmo_agents[t] == '0) m_tmo[t] = 1'b0;
          break;
        end
      end
    end

    // frees
    set_ev_valid[0]      = 1'b0;
    set_ev_valid[1]      = 1'b0;
    res_ev               = '0;
    res_ev[RES_NONE]     = 1'b1;
    res_ev[RES_READ]     = trk.read_free;
    res_ev[RES_WB_ENTRY] = trk.wb_free;
    nfree                = 0;
    if (p_upd_valid && p_upd_action == TRK_RETIRE) begin
      if (st0[p_upd_id] != M_RUN) fail("testbench retired a tracker that is not running");
      freed_line = m_li[p_upd_id];
      free_tracker(p_upd_id, 0);
      nfree++;
    end
    if (p_fill_valid) begin
      if (st0[p_fill_id] != M_WFILL) fail("testbench filled a tracker that is not waiting");
      free_tracker(p_fill_id, 1);
      nfree++;
    end
    if (nfree == 2) cov_two_free++;

    // victim placed at the head of its line
    if (p_vic_valid) begin
      int v;
      int k;
      v = p_vic_id;
      k = line_index(p_vic_op.line);
      cov_vic++;
      if (chain[k].size() > 0) cov_vic_chain++;
      if (freed_line == k) cov_vic_head_free++;
      // a set recall stands for its whole set and is never chained
      if (!((p_vic_op.kind == OPK_MAINT) && (p_vic_op.maint_op == MNT_SET_RECALL))) begin
        chain[k].push_front(v);
      end
      m_st[v]     = M_WAIT;
      m_vic[v]    = 1'b1;
      m_op[v]     = p_vic_op;
      m_li[v]     = k;
      m_masked[v] = 1'b0;
      m_mask[v]   = '0;
      m_whole[v]  = 1'b0;
      if (m_tmo[v]) expect_at(exp_lost, cycle + 1, 1);
      m_tmo[v]    = 1'b0;
      m_maskk[v]  = 1'b1;
      m_pend[v]   = p_vic_pend;
      m_cmpl_op[v] = 1'b0;
      m_miss[v]   = '0;
      m_ownv[v]   = p_vic_ownv;
      m_own[v]    = p_vic_own;
      m_run[v]    = 1'b0;
      m_wait_at[v] = cycle;
      m_dv[v]     = 1'b0;
      m_dd[v]     = 1'b0;
      m_dp[v]     = 1'b0;
      m_wayv[v]   = 1'b1;
      m_set[v]    = p_vic_set;
      m_way[v]    = p_vic_way;
    end

    // allocation
    if (trk.alloc_valid) begin
      op_t o;
      int  k;
      bit  needs;
      bit  claim;
      bit  exp_ready;
      bit  exp_dup;
      bit  exp_chained;
      int  rsv;
      bit  any_req;
      o       = trk.alloc_op;
      k       = line_index(o.line);
      needs   = o.has_data || o.dma_write;
      claim   = p_rsp_valid && (p_rsp.opcode == OP_DATA);
      rsv     = 0;
      any_req = 1'b0;
      for (int t = NumReqTrk; t < NumTrackers; t++) begin
        if (st0[t] == M_FREE && !(p_vic_valid && p_vic_id == t)) rsv++;
      end
      for (int t = 0; t < NumReqTrk; t++) if (st0[t] == M_FREE) any_req = 1'b1;
      if (trk.alloc_reserved) exp_ready = (rsv >= 2);
      else begin
        int cnt;
        cnt = 0;
        for (int t = 0; t < NumReqTrk; t++) begin
          if (st0[t] != M_FREE && m_op[t].source == o.source) cnt++;
        end
        exp_ready = any_req && !(cnt >= int'(cfg.quota[o.source]));
        if (any_req && !exp_ready) cov_quota_block++;
      end
      if (claim && needs) begin
        if (exp_ready) cov_claim_block++;
        exp_ready = 1'b0;
      end
      exp_dup = 1'b0;
      if (!trk.alloc_reserved) begin
        for (int t = 0; t < NumReqTrk; t++) begin
          if (m_st[t] != M_FREE && m_op[t].line == o.line && m_op[t].source == o.source) begin
            exp_dup = 1'b1;
          end
        end
      end
      exp_chained = (chain[k].size() > 0)
                    && !((o.kind == OPK_MAINT) && (o.maint_op == MNT_SET_RECALL));
      if (trk.alloc_ready != exp_ready) begin
        fail($sformatf("alloc_ready %0b, model %0b", trk.alloc_ready, exp_ready));
      end
      if (trk.alloc_duplicate != exp_dup) begin
        fail($sformatf("alloc_duplicate %0b, model %0b", trk.alloc_duplicate, exp_dup));
      end
      if (trk.alloc_chained != exp_chained) begin
        fail($sformatf("alloc_chained %0b, model %0b", trk.alloc_chained, exp_chained));
      end
      if (trk.alloc_ready) begin
        alloc_pending = 1'b0;
        if (exp_dup) cov_dup++;
      end
      if (trk.alloc_ready && !exp_dup) begin
        int id;
        id = int'(trk.alloc_id);
        if (st0[id] != M_FREE || (p_vic_valid && p_vic_id == id)
            || ((id >= NumReqTrk) != trk.alloc_reserved)) begin
          fail($sformatf("alloc_id %0d is not a free tracker of the right pool", id));
        end
        cov_alloc++;
        if (trk.alloc_reserved) cov_rsv_alloc++;
        if (exp_chained) cov_chained++;
        if (p_vic_valid && exp_chained && chain[k].size() == 1 && chain[k][0] == p_vic_id) begin
          cov_alloc_behind_vic++;
        end
        if (!((o.kind == OPK_MAINT) && (o.maint_op == MNT_SET_RECALL))) chain[k].push_back(id);
        m_st[id]       = exp_chained ? M_CHAIN : M_RUN;
        m_op[id]       = o;
        m_li[id]       = k;
        m_masked[id]   = (o.kind == OPK_DMA) && o.dma_write;
        m_mask[id]     = trk.alloc_mask;
        m_maskk[id]    = 1'b1;
        if (m_tmo[id]) expect_at(exp_lost, cycle + 1, 1);
        m_tmo[id]      = 1'b0;
        m_pend[id]     = '0;
        m_miss[id]     = '0;
        m_wayv[id]     = 1'b0;
        m_seen_set[id] = set_hit(id);
        m_seen_res[id] = res_ev;
        m_cmpl_op[id]  = 1'b0;
        if (needs) lb_write(id, trk.alloc_data, trk.alloc_parity, '1);
        m_whole[id]    = &trk.alloc_mask;
        if (!exp_chained) pipe.push_back('{id: id, due: cycle + 2 + rnd(5)});
      end
    end

    // accepted response data
    if (rsp_class == -1 && p_rsp.opcode == OP_DATA) begin
      lb_write(rsp_t, p_rsp.data, p_rsp.parity, m_masked[rsp_t] ? ~m_mask[rsp_t] : '1);
      m_dv[rsp_t] = 1'b1;
      m_dd[rsp_t] = p_rsp.dirty;
      m_dp[rsp_t] = p_rsp.poison;
      cov_data++;
      if (m_masked[rsp_t]) cov_data_masked++;
    end else if (rsp_class == -1 && p_rsp.opcode == OP_INV_SET_ACK) begin
      cov_set_ack++;
    end else if (rsp_class == -1) begin
      cov_ack++;
    end

    // waiting trackers
    for (int t = 0; t < NumTrackers; t++) begin
      if (st0[t] == M_WAIT) begin
        bit [NumAgents-1:0] clear;
        bit [NumAgents-1:0] still;
        clear = '0;
        if (rsp_class == -1 && rsp_t == t) clear[p_rsp.source[AgentW-1:0]] = 1'b1;
        still     = m_pend[t] & ~clear & ~fence_c;
        m_miss[t] = m_miss[t] | (m_pend[t] & fence_c);
        m_pend[t] = still;
        // the tracker waits for its forward to leave the slice
        if (!run0[t]) begin
        end else if (still == '0) begin
          m_st[t]   = M_CQ;
          m_qcyc[t] = cycle;
          if (m_miss[t] != '0) cov_fence_missing++;
          else cov_clean_cmpl++;
        end else if (cycle == m_expire[t]) begin
          m_miss[t]       = m_miss[t] | still;
          m_pend[t]       = '0;
          fence_next      = fence_next | still;
          m_tmo[t]        = 1'b1;
          m_tmo_agents[t] = still;
          expect_at(exp_tmo_count, cycle + 3, $countones(still));
          m_st[t]         = M_CQ;
          m_qcyc[t]       = cycle;
          cov_timeout++;
        end
      end
    end

    // forward that left the slice last cycle, which starts the timer
    if (p_sent_valid) begin
      if (st0[p_sent_id] != M_WAIT || run0[p_sent_id]) begin
        fail($sformatf("testbench sent the forward of tracker %0d, which does not wait for it",
                       p_sent_id));
      end
      m_run[p_sent_id]    = 1'b1;
      m_expire[p_sent_id] = timeout_at();
      if (cycle - m_wait_at[p_sent_id] > int'(cfg.fwd_timeout)) cov_late_start++;
    end

    // parked trackers
    for (int t = 0; t < NumTrackers; t++) begin
      if (st0[t] == M_CHAIN && is_head(t)) begin
        m_st[t]   = M_RQ;
        m_qcyc[t] = cycle;
        cov_chain_wake++;
      end else if (st0[t] == M_PSET && set_hit(t)) begin
        m_st[t]   = M_RQ;
        m_qcyc[t] = cycle;
        cov_set_wake++;
      end else if (st0[t] == M_PRES && res_ev[m_res[t]]) begin
        m_st[t]   = M_RQ;
        m_qcyc[t] = cycle;
        cov_res_wake++;
      end
    end

    // update presented last cycle
    if (p_upd_valid && p_upd_action != TRK_RETIRE && p_upd_action != TRK_NONE) begin
      int u;
      u = p_upd_id;
      if (st0[u] != M_RUN) fail("testbench updated a tracker that is not running");
      case (p_upd_action)
        TRK_WAIT_RSP: begin
          m_st[u]     = M_WAIT;
          m_cmpl_op[u] = 1'b0;
          m_pend[u]   = p_upd_pend;
          m_miss[u]   = '0;
          m_ownv[u]   = p_upd_ownv;
          m_own[u]    = p_upd_own;
          m_run[u]    = 1'b0;
          m_wait_at[u] = cycle;
          m_dv[u]     = 1'b0;
          m_dd[u]     = 1'b0;
          m_dp[u]     = 1'b0;
          m_wayv[u]   = 1'b1;
          m_set[u]    = p_upd_set;
          m_way[u]    = p_upd_way;
        end
        TRK_WAIT_FILL: begin
          m_st[u]   = M_WFILL;
          m_wayv[u] = 1'b1;
          m_set[u]  = p_upd_set;
          m_way[u]  = p_upd_way;
          fills.push_back('{due: cycle + 3 + rnd(30), id: u});
        end
        TRK_PARK_SET: begin
          if (m_seen_set[u] || set_hit(u)) begin
            m_st[u]   = M_RQ;
            m_qcyc[u] = cycle;
            cov_set_now++;
          end else m_st[u] = M_PSET;
        end
        TRK_PARK_RES: begin
          m_res[u] = p_upd_res;
          if (m_seen_res[u][p_upd_res] || res_ev[p_upd_res]) begin
            m_st[u]   = M_RQ;
            m_qcyc[u] = cycle;
            if (p_upd_res != RES_NONE) cov_res_now++;
          end else m_st[u] = M_PRES;
        end
        TRK_PARK_HEAD: begin
          if (is_head(u)) begin
            m_st[u]   = M_RQ;
            m_qcyc[u] = cycle;
          end else begin
            m_st[u] = M_CHAIN;
            cov_head_wait++;
          end
        end
        default: ;
      endcase
    end

    // events seen while the op is in flight
    for (int t = 0; t < NumTrackers; t++) begin
      if (st0[t] == M_RUN && m_st[t] == M_RUN) begin
        m_seen_set[t] = m_seen_set[t] || set_hit(t);
        m_seen_res[t] = m_seen_res[t] | res_ev;
      end
    end

    // handshakes
    if (trk.wake_valid && trk.wake_ready) begin
      if (!wake_loaded) fail("wake handshake without a checked op");
      else if (trk.wake_op !== wake_expect) fail("wake op changed before it was taken");
      pipe.push_back('{id: int'(trk.wake_op.trk), due: cycle + 2 + rnd(5)});
      wake_loaded = 1'b0;
    end
    if (trk.wake_valid && !trk.wake_ready) cov_wake_stall++;
    if (err.valid && !err.ready) cov_err_stall++;

    for (int t = 0; t < NumTrackers; t++) begin
      if ((m_st[t] == M_RQ || m_st[t] == M_CQ) && cycle - m_qcyc[t] > QueueLimit) begin
        fail($sformatf("tracker %0d queued for a wake since cycle %0d", t, m_qcyc[t]));
      end
      if (m_passed[t] > QueueTakes) begin
        fail($sformatf("%s of tracker %0d waits behind %0d other wake ops, at most %0d allowed",
                       (m_st[t] == M_RQ) ? "replay" : "completion", t, m_passed[t], QueueTakes));
        m_passed[t] = 0;
      end
    end

    if (trace_from >= 0 && cycle >= trace_from && cycle <= trace_to) begin
      for (int t = 0; t < NumTrackers; t++) begin
        if (m_st[t] != st0[t]) begin
          $display("[%0d] trace t%0d %s -> %s line %0d set %0d", cycle, t, st0[t].name(),
                   m_st[t].name(), m_li[t], home_set(m_op[t].line));
        end
      end
      if (p_upd_valid) begin
        $display("[%0d] trace upd t%0d %s", cycle, p_upd_id, p_upd_action.name());
      end
      if (set_ev_valid[0]) $display("[%0d] trace set event %0d", cycle, set_ev[0]);
      if (set_ev_valid[1]) $display("[%0d] trace set event %0d", cycle, set_ev[1]);
    end

    // this cycle becomes the previous one
    exp_fence_req     = fence_next;
    p_set_ev_valid[0] = set_ev_valid[0];
    p_set_ev_valid[1] = set_ev_valid[1];
    p_set_ev[0]       = set_ev[0];
    p_set_ev[1]       = set_ev[1];
    p_res_ev          = res_ev;
    p_cq_any          = cq_any;
    p_rq_any          = rq_any;
    p_exp_load        = queue_any && (!trk.wake_valid || trk.wake_ready);
    p_upd_valid       = trk.upd_valid;
    p_upd_id          = int'(trk.upd_id);
    p_upd_action      = trk.upd_action;
    p_upd_res         = trk.upd_resource;
    p_upd_pend        = trk.upd_pending;
    p_upd_ownv        = trk.upd_owner_valid;
    p_upd_own         = trk.upd_owner;
    p_upd_set         = trk.upd_set;
    p_upd_way         = trk.upd_way;
    p_vic_valid       = trk.vic_valid;
    p_vic_id          = int'(trk.vic_id);
    p_vic_op          = trk.vic_op;
    p_vic_pend        = trk.vic_pending;
    p_vic_ownv        = trk.vic_owner_valid;
    p_vic_own         = trk.vic_owner;
    p_vic_set         = trk.vic_set;
    p_vic_way         = trk.vic_way;
    p_fill_valid      = trk.fill_done_valid;
    p_fill_id         = int'(trk.fill_done_id);
    p_sent_valid      = trk.fwd_sent_valid;
    p_sent_id         = int'(trk.fwd_sent_trk);
    p_rsp_valid       = trk.rsp_valid;
    p_rsp             = trk.rsp_msg;
    p_wake_valid      = trk.wake_valid;
    p_wake_ready      = trk.wake_ready;
    p_fence           = fence_c;
    if (c_rd_valid) begin
      p_rd_valid = 1'b1;
      p_rd_id    = c_rd_id;
      e_lb       = c_lb;
      e_lbk      = c_lbk;
      e_lbf      = c_lbf;
      e_mask     = c_mask;
      e_maskk    = c_maskk;
      e_whole    = c_whole;
    end
  endtask

  // ==========================================================================
  // Stimulus, one clock cycle
  // ==========================================================================

  op_t                  a_op;
  bit                   a_reserved;
  logic [    LineW-1:0] a_data;
  logic [ LineParW-1:0] a_parity;
  logic [LineBytes-1:0] a_mask;

  function automatic logic [LineParW-1:0] maybe_bad_parity(logic [LineW-1:0] d);
    logic [LineParW-1:0] p;
    p = parity_of(d);
    if (chance(40)) begin
      p[rnd(LineParW)] ^= 1'b1;
      cov_bad_parity++;
    end
    return p;
  endfunction

  function automatic void new_alloc();
    int r;
    a_op       = '0;
    a_reserved = 1'b0;
    a_op.line  = lines[rnd(NumLines)];
    a_op.tid   = TagIdW'($urandom);
    a_op.part  = PartW'($urandom);
    a_op.way   = WayW'($urandom);
    a_mask     = '0;
    r          = rnd(100);
    if (r < 8) begin
      a_reserved    = 1'b1;
      a_op.kind     = OPK_MAINT;
      a_op.source   = SourceNone;
      a_op.maint_op = chance(400) ? MNT_SET_RECALL : maint_op_e'(rnd(4));
    end else if (r < 32) begin
      a_op.kind         = OPK_DMA;
      a_op.source       = SourceW'(NumAgents + rnd(NumDmaPorts));
      a_op.dma_port     = 2'(a_op.source - NumAgents);
      a_op.dma_write    = chance(600);
      a_op.has_data     = a_op.dma_write;
      a_op.dma_coherent = chance(500);
      a_op.dma_slot     = DmaSlotW'($urandom);
      a_op.opcode       = a_op.dma_write ? OP_DMA_WRITE : OP_DMA_READ;
      if (a_op.dma_write) a_mask = chance(200) ? '1 : {$urandom, $urandom};
      a_op.dma_full_mask = &a_mask;
    end else begin
      a_op.kind     = OPK_REQ;
      a_op.source   = SourceW'(rnd(NumAgents));
      a_op.opcode   = OpcodeW'(OP_GETS + rnd(4));
      a_op.has_data = (a_op.opcode == OP_PUTM);
      if (a_op.has_data) a_mask = '1;
    end

    // reuse a live request's source and line to provoke duplicates
    if (!a_reserved && chance(120)) begin
      int t;
      t = rnd(NumReqTrk);
      if (m_st[t] != M_FREE) begin
        a_op.line   = m_op[t].line;
        a_op.source = m_op[t].source;
        a_op.kind   = (int'(a_op.source) >= NumAgents) ? OPK_DMA : OPK_REQ;
      end
    end
    a_data   = random_line();
    a_parity = maybe_bad_parity(a_data);
  endfunction

  function automatic msg_t response(int t, int agent, logic [OpcodeW-1:0] opcode);
    msg_t m;
    m        = '0;
    m.opcode = opcode;
    m.source = SourceW'(agent);
    m.tid    = {SliceId, TrkW'(t)};
    m.addr   = {m_op[t].line, LineOffW'($urandom)};
    if (opcode == OP_DATA || opcode == OP_INV_SET_DATA) begin
      m.has_data = 1'b1;
      m.data     = random_line();
      m.parity   = maybe_bad_parity(m.data);
      m.dirty    = chance(500);
      m.poison   = chance(100);
    end
    return m;
  endfunction

  function automatic void schedule_answers(int t, bit [NumAgents-1:0] pend, bit ownv,
                                           bit [AgentW-1:0] own, bit recall);
    int span;
    span = (cfg.fwd_timeout == 0) ? 4 : int'(cfg.fwd_timeout) * 9 / 10;
    if (stream) span = 3;
    for (int a = 0; a < NumAgents; a++) begin
      if (pend[a] && (stream || chance(930))) begin
        logic [OpcodeW-1:0] opcode;
        if (recall) opcode = OP_INV_SET_ACK;
        else if (ownv && own == AgentW'(a) && chance(900)) opcode = OP_DATA;
        else opcode = OP_INV_ACK;
        rsched.push_back('{due: cycle + 2 + rnd(span), msg: response(t, a, opcode)});
      end
    end
  endfunction

  // The forward leaves the slice two or more cycles after its op left P. A
  // few wait far longer, as behind a full output queue, and hold every
  // forward behind them.
  function automatic void schedule_send(int t);
    int due;
    int span;
    span = (cfg.fwd_timeout == 0) ? 4 : 2 * int'(cfg.fwd_timeout);
    due  = cycle + 2 + rnd(6);
    if (!stream && chance(20)) due = cycle + 2 + rnd(span + 50);
    if (sends.size() > 0 && sends[$].due > due) due = sends[$].due;
    sends.push_back('{due: due, id: t});
  endfunction

  function automatic bit [NumAgents-1:0] random_agents();
    bit [NumAgents-1:0] p;
    p = '0;
    if (chance(50)) return p;
    for (int n = 0; n < 1 + rnd(4); n++) p[rnd(NumAgents)] = 1'b1;
    return p;
  endfunction

  function automatic int pick_set_index(bit [NumAgents-1:0] p);
    int k;
    int n;
    n = 0;
    for (int a = 0; a < NumAgents; a++) if (p[a]) n++;
    k = rnd(n);
    for (int a = 0; a < NumAgents; a++) begin
      if (p[a]) begin
        if (k == 0) return a;
        k--;
      end
    end
    return 0;
  endfunction

  function automatic msg_t unexpected_response();
    int   cls;
    int   t;
    int   a;
    msg_t m;
    cls = rnd(NumUnexpected);
    t   = rnd(NumTrackers);
    for (int tries = 0; tries < 16 && cls >= 2; tries++) begin
      if (m_st[t] == M_WAIT && m_pend[t] != '0 && (cls != 7 || is_recall(t))) break;
      t = rnd(NumTrackers);
    end
    a = rnd(NumAgents);
    if (m_st[t] == M_WAIT && m_pend[t] != '0) a = pick_set_index(m_pend[t]);
    m = response(t, a, OP_INV_ACK);
    case (cls)
      0: m.tid[TagIdW-1:TrkW] = SliceId + SliceW'(1 + rnd(3));
      2: begin
        for (int n = 0; n < NumAgents; n++) begin
          if (!m_pend[t][n]) begin
            m.source = SourceW'(n);
            break;
          end
        end
      end
      3: m = response(t, a, OP_DATA);
      4: m.addr = {lines[rnd(NumLines)] ^ LineAddrW'(1 << 20), LineOffW'(0)};
      5: m.source = SourceW'(NumAgents + rnd(NumDmaPorts));
      6: m.opcode = is_recall(t) ? OP_INV_ACK : OP_INV_SET_ACK;
      7: begin
        m = response(t, a, chance(500) ? OP_INV_SET_DATA : OP_GETS);
        if (m.opcode == OP_INV_SET_DATA) begin
          m.addr = with_slice(m.addr, chance(500) ? SliceId : SliceId + SliceW'(1 + rnd(3)));
        end
      end
      default: ;
    endcase
    return m;
  endfunction

  function automatic bit line_busy_for_victim(int k);
    int h;
    if (p_vic_valid && line_index(p_vic_op.line) == k) return 1'b1;
    if (p_upd_valid && m_li[p_upd_id] == k && p_upd_action != TRK_RETIRE
        && p_upd_action != TRK_PARK_SET && p_upd_action != TRK_PARK_RES
        && p_upd_action != TRK_PARK_HEAD) begin
      return 1'b1;
    end
    if (trk.upd_valid && m_li[trk.upd_id] == k && trk.upd_action != TRK_RETIRE
        && trk.upd_action != TRK_PARK_SET && trk.upd_action != TRK_PARK_RES
        && trk.upd_action != TRK_PARK_HEAD) begin
      return 1'b1;
    end
    if (chain[k].size() == 0) return 1'b0;
    h = chain[k][0];
    return (m_st[h] == M_WAIT) || (m_st[h] == M_WFILL) || (m_st[h] == M_CQ);
  endfunction

  task automatic drive();
    trk.upd_valid       = 1'b0;
    trk.vic_valid       = 1'b0;
    trk.fill_done_valid = 1'b0;
    trk.fwd_sent_valid  = 1'b0;
    trk.rsp_valid       = 1'b0;
    trk.lb_rd_valid     = 1'b0;
    c_rd_valid          = 1'b0;
    trk.read_free       = drain || chance(100);
    trk.wb_free         = drain || chance(100);
    trk.busy_set        = chance(900) ? pool_sets[rnd(NumPoolSets)] : SetW'($urandom);

    // fences raised by timeouts, applied a little later, and rare releases
    for (int j = fence_set.size() - 1; j >= 0; j--) begin
      if (fence_set[j].due <= cycle) begin
        trk.fence[fence_set[j].agent] = 1'b1;
        fence_set.delete(j);
      end
    end
    for (int a = 0; a < NumAgents; a++) begin
      if (trk.fence_req[a]) fence_set.push_back('{due: cycle + 1 + rnd(4), agent: a});
    end
    if (!drain && !stream) begin
      int a;
      int r;
      a = rnd(NumAgents);
      r = rnd(1000);
      if (r < 3) trk.fence[a] = 1'b1;
      else if (r < 33) trk.fence[a] = 1'b0;
      else if (r < 34) cfg.fence[a] = 1'b1;
      else if (r < 54) cfg.fence[a] = 1'b0;
    end

    // arbiter side
    if (alloc_pending) begin
      alloc_age++;
      if (alloc_age > 40) alloc_pending = 1'b0;
    end else if (!drain && chance(450) && (!stream || live_trackers() < StreamLive)) begin
      new_alloc();
      alloc_pending = !stream || stream_line();
      alloc_age     = 0;
    end
    trk.alloc_valid    = alloc_pending;
    trk.alloc_reserved = a_reserved;
    trk.alloc_op       = a_op;
    trk.alloc_data     = a_data;
    trk.alloc_parity   = a_parity;
    trk.alloc_mask     = a_mask;

    // pipeline side: one update per cycle
    for (int j = 0; j < pipe.size(); j++) begin
      if (pipe[j].due <= cycle) begin
        int          t;
        bit          head;
        trk_action_e action;
        int          r;
        t    = pipe[j].id;
        head = is_recall(t)
               || (is_head(t) && !(p_vic_valid && line_index(p_vic_op.line) == m_li[t]));
        r    = rnd(100);
        if (!head) action = TRK_PARK_HEAD;
        else if (drain) action = TRK_RETIRE;
        else if (stream && m_cmpl_op[t]) action = (r < 97) ? TRK_WAIT_RSP : TRK_RETIRE;
        else if (stream) action = (r < 10) ? TRK_PARK_RES : TRK_WAIT_RSP;
        else if (m_cmpl_op[t])
          action = (r < 80) ? TRK_RETIRE : (r < 90) ? TRK_PARK_RES : TRK_WAIT_RSP;
        else if (r < 30) action = TRK_WAIT_RSP;
        else if (r < 45) action = TRK_WAIT_FILL;
        else if (r < 55) action = TRK_PARK_SET;
        else if (r < 65) action = TRK_PARK_RES;
        else if (r < 68) action = TRK_NONE;
        else action = TRK_RETIRE;

        trk.upd_valid       = 1'b1;
        trk.upd_id          = TrkW'(t);
        trk.upd_action      = action;
        trk.upd_resource    = stream ? RES_NONE : resource_e'(rnd(4));
        trk.upd_pending     = !stream ? random_agents()
                                      : chance(750) ? '0 : NumAgents'(1) << rnd(NumAgents);
        trk.upd_owner_valid = chance(500) && !is_recall(t) && (trk.upd_pending != '0);
        trk.upd_owner       = AgentW'(pick_set_index(trk.upd_pending));
        trk.upd_set         = chance(900) ? home_set(m_op[t].line) : SetW'($urandom);
        trk.upd_way         = WayW'($urandom);
        if (action == TRK_WAIT_RSP) begin
          schedule_answers(t, trk.upd_pending, trk.upd_owner_valid, trk.upd_owner, is_recall(t));
          schedule_send(t);
        end
        if (action == TRK_NONE) pipe[j].due = cycle + 3;
        else pipe.delete(j);
        break;
      end
    end

    drive_vic_query();

    // victim taken in P
    if (!drain && !stream && trk.vic_avail && chance(150)) begin
      int k;
      k = rnd(NumLines);
      if (!line_busy_for_victim(k)) begin
        op_t v;
        bit  recall;
        v        = '0;
        v.line   = lines[k];
        v.opcode = OpcodeW'($urandom);
        v.tid    = TagIdW'($urandom);
        v.source = SourceW'($urandom);
        v.way    = WayW'($urandom);
        recall   = chance(200);
        if (recall) begin
          v.kind     = OPK_MAINT;
          v.maint_op = MNT_SET_RECALL;
        end else v.kind = OPK_REPLAY;
        trk.vic_valid       = 1'b1;
        trk.vic_op          = v;
        trk.vic_pending     = random_agents();
        trk.vic_owner_valid = !recall && chance(500) && (trk.vic_pending != '0);
        trk.vic_owner       = AgentW'(pick_set_index(trk.vic_pending));
        trk.vic_set         = home_set(lines[k]);
        trk.vic_way         = WayW'($urandom);
        schedule_answers(int'(trk.vic_id), trk.vic_pending, trk.vic_owner_valid, trk.vic_owner,
                         recall);
        schedule_send(int'(trk.vic_id));
      end
    end

    // fill path
    for (int j = 0; j < fills.size(); j++) begin
      if (fills[j].due <= cycle) begin
        trk.fill_done_valid = 1'b1;
        trk.fill_done_id    = TrkW'(fills[j].id);
        fills.delete(j);
        break;
      end
    end

    // forwards leave the slice in the order their ops left P
    if (sends.size() > 0 && sends[0].due <= cycle) begin
      trk.fwd_sent_valid = 1'b1;
      trk.fwd_sent_trk   = TrkW'(sends[0].id);
      void'(sends.pop_front());
    end

    // agents answering, plus injected bad responses
    for (int j = 0; j < rsched.size(); j++) begin
      if (rsched[j].due <= cycle) begin
        msg_t m;
        m = rsched[j].msg;
        rsched.delete(j);
        if (!(fence_now() [m.source[AgentW-1:0]] && chance(500))) begin
          trk.rsp_valid = 1'b1;
          trk.rsp_msg   = m;
        end
        break;
      end
    end
    if (!trk.rsp_valid && !drain && !stream && chance(70)) begin
      trk.rsp_valid = 1'b1;
      trk.rsp_msg   = unexpected_response();
    end

    // Line buffer read, expected bytes taken from the model now. As in P,
    // only a running tracker is read, because only it can never be written
    // in the same cycle.
    if (chance(500)) begin
      int id;
      int running[$];
      for (int t = 0; t < NumTrackers; t++) if (m_st[t] == M_RUN) running.push_back(t);
      if (running.size() > 0) id = running[rnd(running.size())];
      else id = -1;
      if (id >= 0) begin
        trk.lb_rd_valid = 1'b1;
        trk.lb_rd_id    = TrkW'(id);
        c_rd_valid      = 1'b1;
        c_rd_id         = id;
        for (int b = 0; b < LineBytes; b++) begin
          c_lb[b]  = m_lb[id][b];
          c_lbk[b] = m_lbk[id][b];
          c_lbf[b] = m_lbf[id][b];
        end
        c_mask  = m_mask[id];
        c_maskk = m_maskk[id];
        c_whole = m_whole[id];
      end
    end

    // backpressure
    if (wake_low > 0) begin
      wake_low--;
      trk.wake_ready = 1'b0;
    end else begin
      trk.wake_ready = chance(stream ? 500 : 750);
      if (!drain && !stream && chance(15)) wake_low = 10 + rnd(30);
    end
    if (err_low >= 2) begin
      err_low   = 0;
      err.ready = 1'b1;
    end else begin
      err.ready = chance(850);
      err_low   = err.ready ? 0 : err_low + 1;
    end
  endtask

  // The stream keeps one tracker per line, because a chain replay behind a
  // retired head would stop its line from completing.
  function automatic bit stream_line();
    int free[$];
    for (int k = 0; k < NumLines; k++) if (chain[k].size() == 0) free.push_back(k);
    if (free.size() == 0) return 1'b0;
    a_op.line = lines[free[rnd(free.size())]];
    return 1'b1;
  endfunction

  function automatic int live_trackers();
    int n;
    n = 0;
    for (int t = 0; t < NumTrackers; t++) if (m_st[t] != M_FREE) n++;
    return n;
  endfunction

  // Completion stream: P sends most completions back to wait for one quick
  // answer or none, and the arbiter takes a wake op in about half of the
  // cycles, so that completions queue faster than they are taken. P parks a
  // few requests on no resource (RES_NONE), which replays them at once.
  function automatic void stream_config();
    for (int s = 0; s < NumSources; s++) cfg.quota[s] = (TrkW + 1)'(StreamLive);
    cfg.fwd_timeout = TimeoutW'(FwdTimeoutReset);
  endfunction

  function automatic void random_config();
    for (int s = 0; s < NumSources; s++) begin
      cfg.quota[s] = (TrkW + 1)'(chance(30) ? 0 : 1 + rnd(12));
    end
    cfg.fwd_timeout = chance(50) ? '0 : TimeoutW'(20 + rnd(200));
  endfunction

  function automatic bit quiet();
    if (pipe.size() != 0 || rsched.size() != 0 || fills.size() != 0) return 1'b0;
    if (sends.size() != 0) return 1'b0;
    if (err_q.size() != 0 || trk.wake_valid || alloc_pending) return 1'b0;
    for (int t = 0; t < NumTrackers; t++) if (m_tmo[t]) return 1'b0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (!(m_st[t] inside {M_FREE, M_PSET, M_PRES, M_CHAIN})) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  task automatic idle_inputs();
    trk.alloc_valid     = 1'b0;
    trk.alloc_reserved  = 1'b0;
    trk.alloc_op        = '0;
    trk.alloc_data      = '0;
    trk.alloc_parity    = '0;
    trk.alloc_mask      = '0;
    trk.busy_set        = '0;
    trk.upd_valid       = 1'b0;
    trk.upd_id          = '0;
    trk.upd_action      = TRK_NONE;
    trk.upd_resource    = RES_READ;
    trk.upd_pending     = '0;
    trk.upd_owner_valid = 1'b0;
    trk.upd_owner       = '0;
    trk.upd_set         = '0;
    trk.upd_way         = '0;
    trk.vic_query_line      = '0;
    trk.vic_query_trk       = '0;
    trk.vic_query_trk_valid = 1'b0;
    trk.vic_valid       = 1'b0;
    trk.vic_op          = '0;
    trk.vic_pending     = '0;
    trk.vic_owner_valid = 1'b0;
    trk.vic_owner       = '0;
    trk.vic_set         = '0;
    trk.vic_way         = '0;
    trk.lb_rd_valid     = 1'b0;
    trk.lb_rd_id        = '0;
    trk.wake_ready      = 1'b0;
    trk.rsp_valid       = 1'b0;
    trk.rsp_msg         = '0;
    trk.fill_done_valid = 1'b0;
    trk.fill_done_id    = '0;
    trk.fwd_sent_valid  = 1'b0;
    trk.fwd_sent_trk    = '0;
    trk.read_free       = 1'b0;
    trk.wb_free         = 1'b0;
    err.ready           = 1'b0;
  endtask

  task automatic hold_reset(int n);
    rst_n = 1'b0;
    idle_inputs();
    repeat (n) @(posedge clk);
    @(negedge clk);
    model_reset();
    exp_tmo_count.delete();
    exp_unexp_count.delete();
    exp_fenced_count.delete();
    exp_lost.delete();
    rst_n = 1'b1;
  endtask

  initial begin
    int limit;
    int reset_at;
    bit quiet_seen;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 60000;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = -1;
    void'($urandom(seed));
    query_seed   = seed;
    query_shared = $test$plusargs("query_shared");

    for (int k = 0; k < NumPoolSets; k++) pool_sets[k] = SetW'((k * 293 + 3) % Sets);
    for (int k = 0; k < NumLines; k++) begin
      lines[k] = LineAddrW'({(k / NumPoolSets) + 1, 11'b0}) | LineAddrW'(pool_sets[k%NumPoolSets]);
    end

    cfg             = '0;
    cfg.fwd_timeout = TimeoutW'(FwdTimeoutReset);
    trk.fence       = '0;
    stream = $test$plusargs("stream");
    if (stream) stream_config();
    else random_config();
    longest_replay = 0;
    longest_cmpl = 0;
    failed     = 1'b0;
    errors     = 0;
    drain      = 1'b0;
    wake_low   = 0;
    err_low    = 0;
    cycle      = 0;
    reset_at   = cycles / 2;
    limit      = int'(cycles) + DrainLimit;
    quiet_seen = 1'b0;
    foreach (cov_unexp[i]) cov_unexp[i] = 0;
    cov_late_start = 0;

    hold_reset(5);
    while (1) begin
      if (cycle == reset_at) begin
        hold_reset(3);
        fence_set.delete();
      end
      if (!stream && (cycle % 5000 == 4999)) random_config();
      drain = (cycle >= cycles);

      drive();
      #3;
      model_step();
      if (errors > 10) break;
      if (drain && quiet()) begin
        if (quiet_seen) break;
        quiet_seen = 1'b1;
      end
      cycle++;
      if (cycle > limit) begin
        fail("watchdog: drain did not finish");
        break;
      end
      @(negedge clk);
    end

    $display("wake queue: longest replay wait %0d ops, longest completion wait %0d ops, %0d replays taken ahead of a queued completion",
             longest_replay, longest_cmpl, cov_replay_turn);

    // every stimulus class must have been reached
    if (stream) begin
      if (!failed && cov_replay_turn == 0) fail("no replay was taken ahead of a queued completion");
    end else begin
      string missing;
      missing = "";
      if (cov_alloc == 0) missing = {missing, " alloc"};
      if (cov_chained == 0) missing = {missing, " chained"};
      if (cov_dup == 0) missing = {missing, " duplicate"};
      if (cov_quota_block == 0) missing = {missing, " quota"};
      if (cov_rsv_alloc == 0) missing = {missing, " reserved"};
      if (cov_claim_block == 0) missing = {missing, " write_port"};
      if (cov_vic == 0) missing = {missing, " victim"};
      if (cov_vic_chain == 0) missing = {missing, " victim_head"};
      if (cov_vic_head_free == 0) missing = {missing, " victim_head_free"};
      if (cov_alloc_behind_vic == 0) missing = {missing, " alloc_behind_victim"};
      if (cov_ack == 0) missing = {missing, " inv_ack"};
      if (cov_data == 0) missing = {missing, " data"};
      if (cov_data_masked == 0) missing = {missing, " data_masked"};
      if (cov_set_ack == 0) missing = {missing, " set_ack"};
      if (cov_timeout == 0) missing = {missing, " timeout"};
      if (cov_late_start == 0) missing = {missing, " late_start"};
      if (cov_fence_missing == 0) missing = {missing, " fence"};
      if (cov_clean_cmpl == 0) missing = {missing, " clean_completion"};
      if (cov_set_wake == 0) missing = {missing, " set_wake"};
      if (cov_set_now == 0) missing = {missing, " set_seen"};
      if (cov_res_wake == 0) missing = {missing, " resource_wake"};
      if (cov_res_now == 0) missing = {missing, " resource_seen"};
      if (cov_head_wait == 0) missing = {missing, " park_head"};
      if (cov_chain_wake == 0) missing = {missing, " chain_wake"};
      if (cov_wake_stall == 0) missing = {missing, " wake_stall"};
      if (cov_two_free == 0) missing = {missing, " two_frees"};
      if (cov_err_stall == 0) missing = {missing, " err_stall"};
      if (cov_bad_parity == 0) missing = {missing, " bad_parity"};
      if (cov_query_hit == 0) missing = {missing, " victim_query"};
      if (cov_query_retiring == 0) missing = {missing, " victim_query_retiring"};
      if (cov_query_own == 0) missing = {missing, " victim_query_own"};
      if (cov_set_data_own == 0) missing = {missing, " set_data_own_slice"};
      if (cov_set_data_foreign == 0) missing = {missing, " set_data_other_slice"};
      for (int i = 0; i < NumUnexpected; i++) begin
        if (cov_unexp[i] == 0) missing = {missing, $sformatf(" unexpected_%0d", i)};
      end
      $display(
          "coverage: err_drop %0d alloc %0d chained %0d dup %0d quota %0d victim %0d/%0d/%0d ack %0d data %0d/%0d timeout %0d fence %0d set %0d/%0d res %0d/%0d head %0d query %0d/%0d/%0d unexpected %0d %0d %0d %0d %0d %0d %0d %0d",
          cov_err_drop, cov_alloc, cov_chained, cov_dup, cov_quota_block, cov_vic, cov_vic_chain,
          cov_vic_head_free, cov_ack, cov_data, cov_data_masked, cov_timeout, cov_fence_missing,
          cov_set_wake, cov_set_now, cov_res_wake, cov_res_now, cov_head_wait, cov_query_hit,
          cov_query_retiring, cov_query_own, cov_unexp[0],
          cov_unexp[1], cov_unexp[2], cov_unexp[3], cov_unexp[4], cov_unexp[5], cov_unexp[6],
          cov_unexp[7]);
      if (!failed && missing != "") fail({"stimulus never reached:", missing});
    end

    if (failed) $display("TEST FAILED trk_unit: %s", fail_reason);
    else $display("TEST PASSED trk_unit");
    $finish;
  end

endmodule
