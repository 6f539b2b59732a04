// ============================================================================
// eyd_tb_agent.svh : L2 agent model and coherence invariant checks
// ============================================================================

typedef enum int {
  L2_I,
  L2_S,
  L2_E,
  L2_M,
  L2_IS_D,
  L2_IS_D_I,
  L2_IM_D,
  L2_SM_D,
  L2_MI_A,
  L2_EI_A,
  L2_SI_A,
  L2_II_A,
  L2_IM_D_I
} l2_state_e;

typedef enum int {
  FAULT_PARITY,
  FAULT_OPCODE,
  FAULT_RESERVED,
  FAULT_SOURCE,
  FAULT_PARTITION,
  FAULT_DUPLICATE,
  FAULT_UNEXPECTED_ACK,
  FAULT_UNEXPECTED_DATA,
  FAULT_SHARER_DATA,
  FAULT_STALE_PUT,
  FAULT_SILENCE,
  NumFaults
} fault_e;

// ============================================================================
// Invariants shared by all agents
// ============================================================================

class eyd_tb_golden;
  // readable copies per line: bit a set while agent a holds S, E or M
  bit [NumAgents-1:0] readers[longint unsigned];
  bit [NumAgents-1:0] writers[longint unsigned];
  // every value each line has held since the test began, oldest first
  bit [        511:0] history[longint unsigned]                              [$];
  bit                 unchecked[longint unsigned];  // written by DMA as well
  bit [NumAgents-1:0] fenced;  // left out of the invariant

  function void set_state(longint unsigned line, int agent, l2_state_e st);
    if (!readers.exists(line)) begin
      readers[line] = '0;
      writers[line] = '0;
    end
    readers[line][agent] = st == L2_S && !fenced[agent];
    writers[line][agent] = (st == L2_E || st == L2_M) && !fenced[agent];
    if ($countones(
            writers[line]
        ) > 1 || (writers[line] != '0 && (readers[line] & ~writers[line]) != '0))
      tb_error($sformatf(
               "line 0x%010h has writers 0x%03h and readers 0x%03h",
               line << 6,
               writers[line],
               readers[line]
               ));
  endfunction

  function void fence(int agent);
    fenced[agent] = 1'b1;
    foreach (readers[l]) begin
      readers[l][agent] = 1'b0;
      writers[l][agent] = 1'b0;
    end
  endfunction

  function int version(longint unsigned line);
    return history.exists(line) ? history[line].size() : 0;
  endfunction

  function bit [511:0] current(longint unsigned line);
    if (!history.exists(line) || history[line].size() == 0) return initial_line(line);
    return history[line][$];
  endfunction

  function void wrote(longint unsigned line, bit [511:0] value);
    history[line].push_back(value);
  endfunction

  // a read returns the value in force when it was ordered, which lies
  // between the value at issue and the newest one
  function void check_read(longint unsigned line, bit [511:0] value, int issued, int agent);
    int n;
    if (unchecked.exists(line)) return;
    n = version(line);
    if (issued == 0 && value == initial_line(line)) return;
    for (int v = (issued > 0 ? issued - 1 : 0); v < n; v++) if (history[line][v] == value) return;
    tb_error($sformatf(
             "agent %0d read line 0x%010h: %h is no value written since its request",
             agent,
             line << 6,
             value
             ));
  endfunction
endclass

// ============================================================================
// L2 agent
// ============================================================================

class eyd_tb_agent;
  typedef struct {
    l2_state_e       st;
    bit [511:0]      data;
    bit              poison;
    bit              dirty;
    int              tid;
    bit              store_pending;
    bit              deferred;
    eyd_tb_msg       defer_msg;
    int              issued_version;
    longint unsigned issued_cycle;
  } line_t;

  int                   id;
  eyd_tb_tx             req_tx;
  eyd_tb_tx             rsp_tx;
  mailbox #(eyd_tb_msg) fwd_box;
  mailbox #(eyd_tb_msg) rsp_box;
  eyd_tb_golden         golden;
  virtual eyd_beat_if   clk_vif;

  line_t                lines[longint unsigned];
  longint unsigned      pool                                                            [        $];
  int                   part;

  // behaviour
  int                   max_outstanding;
  int                   pct_load;
  int                   pct_store;
  int                   pct_evict;
  int                   pct_silent;  // share of S evictions without PutS
  int                   max_gap;
  int                   stall_limit;  // cycles without a new operation before giving up
  bit                   clean_ack;  // a clean copy answers Fwd-GetM with Inv-Ack
  bit                   expect_errors;  // error responses are part of the test

  // rogue behaviour
  int                   pct_fault;  // share of messages that bring a bad one along
  int                   pct_silence;  // share of forwards left unanswered
  int                   bad_part;  // a partition SRC_PARTS refuses, -1 for none
  int                   force_fault;  // class of a bad copy for the next request, -1 for none
  longint unsigned      junk_line;  // line nobody uses, for unexpected responses
  bit                   silent;  // stopped answering, waits for its fence
  bit                   dup_tid                                                         [      256];
  int                   injected                                                        [NumFaults];

  // test control: forwards for these lines wait until released
  bit                   hold_line[longint unsigned];
  eyd_tb_msg            held                                                            [        $];

  // bookkeeping
  int                   outstanding;
  bit                   tid_busy                                                        [      256];
  longint unsigned      tid_line                                                        [      256];
  int                   tid_next;
  longint unsigned      ops_done;
  longint unsigned      completed;
  longint unsigned      error_responses;
  longint unsigned      latency_sum;
  longint unsigned      latency_max;
  longint unsigned      inv_sets;
  bit                   stop;

  function new(int id, eyd_tb_tx req_tx, eyd_tb_tx rsp_tx, eyd_tb_golden golden,
               virtual eyd_beat_if clk_vif);
    this.id = id;
    this.req_tx = req_tx;
    this.rsp_tx = rsp_tx;
    this.golden = golden;
    this.clk_vif = clk_vif;
    fwd_box = new();
    rsp_box = new();
    part = 0;
    max_outstanding = 4;
    pct_load = 45;
    pct_store = 35;
    pct_evict = 20;
    pct_silent = 25;
    max_gap = 4;
    stall_limit = 20000;
    clean_ack = 0;
    expect_errors = 0;
    pct_fault = 0;
    force_fault = -1;
    pct_silence = 0;
    bad_part = -1;
    junk_line = 0;
    silent = 0;
    stop = 0;
    clear();
  endfunction

  function void clear();
    lines.delete();
    outstanding = 0;
    foreach (tid_busy[t]) tid_busy[t] = 0;
    tid_next = 0;
    ops_done = 0;
    completed = 0;
    error_responses = 0;
    latency_sum = 0;
    latency_max = 0;
    inv_sets = 0;
    foreach (dup_tid[t]) dup_tid[t] = 0;
    foreach (injected[f]) injected[f] = 0;
  endfunction

  function l2_state_e state(longint unsigned line);
    return lines.exists(line) ? lines[line].st : L2_I;
  endfunction

  function bit transient(longint unsigned line);
    return state(line) > L2_M;
  endfunction

  function void set(longint unsigned line, l2_state_e st);
    if (!lines.exists(line)) begin
      lines[line].data = '0;
      lines[line].poison = 0;
      lines[line].dirty = 0;
      lines[line].deferred = 0;
      lines[line].store_pending = 0;
    end
    lines[line].st = st;
    golden.set_state(line, id, st);
  endfunction

  function int new_tid(longint unsigned line);
    for (int k = 0; k < 256; k++) begin
      int t;
      t = (tid_next + k) % 256;
      if (!tid_busy[t]) begin
        tid_busy[t] = 1;
        tid_line[t] = line;
        tid_next = (t + 1) % 256;
        return t;
      end
    end
    tb_error($sformatf("agent %0d ran out of tags", id));
    return 0;
  endfunction

  // ==========================================================================
  // Messages toward the home
  // ==========================================================================

  function void send_request(int op, longint unsigned line);
    eyd_tb_msg m;
    int        t;
    t = new_tid(line);
    lines[line].tid = t;
    lines[line].issued_cycle = cycle;
    lines[line].issued_version = golden.version(line);
    m = make_msg(op, id, t, line << 6);
    m.hdr.part = PartW'(part);
    if (op == OP_PUTM) begin
      m.line = lines[line].data;
      m.hdr.poison = lines[line].poison;
      m.hdr.dirty = lines[line].dirty;
    end
    outstanding++;
    if (force_fault >= 0 || pct_fault != 0 && $urandom_range(99) < pct_fault) send_bad_request(m);
    else req_tx.send(m);
  endfunction

  // ==========================================================================
  // Rogue messages
  // ==========================================================================

  // The bad copy goes out next to the request, which the agent still sends
  // whole. The home drops the copy or answers it with an error.
  function void send_bad_request(eyd_tb_msg m);
    eyd_tb_msg bad;
    fault_e    f;
    bit        get;
    get = m.hdr.opcode == OP_GETS || m.hdr.opcode == OP_GETM;
    bad = m.copy();
    if (force_fault >= 0) begin
      f = fault_e'(force_fault);
      force_fault = -1;
    end else begin
      do
      f = fault_e'($urandom_range(int'(FAULT_DUPLICATE)));
      while (!get && (f == FAULT_PARTITION || f == FAULT_DUPLICATE) ||
             f == FAULT_PARTITION && bad_part < 0);
    end
    injected[f]++;
    case (f)
      FAULT_PARITY: bad.corrupt_beat = $urandom_range(bad.beats() - 1);
      FAULT_OPCODE: begin
        case ($urandom_range(
            3
        ))
          0: bad.hdr.opcode = OP_FWD_GETS;
          1: bad.hdr.opcode = OP_INV_ACK;
          2: bad.hdr.opcode = OP_DMA_READ;
          default: bad.hdr.opcode = OpcodeW'(8'h7F);
        endcase
      end
      FAULT_RESERVED: begin
        case ($urandom_range(
            2
        ))
          0: bad.hdr.reserved_12 = 4'(1 + $urandom_range(14));
          1: bad.hdr.reserved_31 = 1'b1;
          default: bad.hdr.reserved_hi[$urandom_range(BeatW-HdrUsedW-1)] = 1'b1;
        endcase
      end
      FAULT_SOURCE: bad.hdr.source = SourceW'((id + 1 + $urandom_range(NumAgents - 2)) % NumAgents);
      FAULT_PARTITION: bad.hdr.part = PartW'(bad_part);
      default: begin
        bad.hdr.tid = TagIdW'(new_tid(m.addr() >> 6));
        dup_tid[bad.hdr.tid] = 1;
        outstanding++;
      end
    endcase
    if (f == FAULT_DUPLICATE) begin
      req_tx.send(m);
      req_tx.send(bad);
    end else begin
      req_tx.send(bad);
      req_tx.send(m);
    end
  endfunction

  // an answer to nothing, on a line no tracker can hold
  function void send_unexpected();
    eyd_tb_msg m;
    bit        with_data;
    with_data = $urandom_range(1);
    m = make_msg(with_data ? OP_DATA : OP_INV_ACK, id, $urandom_range(255), junk_line << 6);
    if (with_data) begin
      for (int k = 0; k < 16; k++) m.line[32*k+:32] = $urandom;
      m.hdr.dirty = 1;
    end
    injected[with_data?FAULT_UNEXPECTED_DATA : FAULT_UNEXPECTED_ACK]++;
    rsp_tx.send(m);
  endfunction

  // a Put for a line the agent does not hold, answered as stale
  function void send_stale_put(longint unsigned line);
    bit with_data;
    with_data = $urandom_range(1);
    set(line, L2_II_A);
    if (with_data) begin
      for (int k = 0; k < 16; k++) lines[line].data[32*k+:32] = $urandom;
      lines[line].dirty  = 1;
      lines[line].poison = 0;
    end
    injected[FAULT_STALE_PUT]++;
    send_request(with_data ? OP_PUTM : OP_PUTS, line);
  endfunction

  function void go_silent();
    silent = 1;
    injected[FAULT_SILENCE]++;
    golden.fence(id);
    tb_note($sformatf("agent %0d stops answering forwards", id));
  endfunction

  function void send_response(int op, eyd_tb_msg fwd, bit with_data);
    eyd_tb_msg       m;
    longint unsigned line;
    line = fwd.addr() >> 6;
    m = make_msg(op, id, int'(fwd.hdr.tid), line << 6);
    if (with_data) begin
      m.line = lines[line].data;
      m.hdr.poison = lines[line].poison;
      m.hdr.dirty = lines[line].dirty;
      lines[line].dirty = 0;
    end
    rsp_tx.send(m);
  endfunction

  // ==========================================================================
  // Processor side operations
  // ==========================================================================

  function void store_word(longint unsigned line);
    int w;
    w = $urandom_range(7);
    for (int k = 0; k < 8; k++)
    lines[line].data[64*w+8*k+:8] = fresh_byte(line * 64 + longint'(8 * w + k));
    lines[line].dirty = 1;
    if (!lines[line].poison) golden.wrote(line, lines[line].data);
  endfunction

  function void load(longint unsigned line);
    case (state(
        line
    ))
      L2_I: begin
        set(line, L2_IS_D);
        send_request(OP_GETS, line);
      end
      L2_S, L2_E, L2_M: begin
        if (!lines[line].poison && !golden.unchecked.exists(
                line
            ) && lines[line].data != golden.current(
                line
            ))
          tb_error($sformatf(
                   "agent %0d holds stale line 0x%010h in %s", id, line << 6, state(line).name()));
      end
      default: ;
    endcase
  endfunction

  function void store(longint unsigned line);
    case (state(
        line
    ))
      L2_I: begin
        set(line, L2_IM_D);
        lines[line].store_pending = 1;
        send_request(OP_GETM, line);
      end
      L2_S: begin
        set(line, L2_SM_D);
        lines[line].store_pending = 1;
        send_request(OP_GETM, line);
      end
      L2_E, L2_M: begin
        set(line, L2_M);
        store_word(line);
      end
      default: ;
    endcase
  endfunction

  function void evict(longint unsigned line);
    case (state(
        line
    ))
      L2_S: begin
        if ($urandom_range(99) < pct_silent) begin
          set(line, L2_I);
        end else begin
          set(line, L2_SI_A);
          send_request(OP_PUTS, line);
        end
      end
      L2_E: begin
        set(line, L2_EI_A);
        send_request(OP_PUTS, line);
      end
      L2_M: begin
        set(line, L2_MI_A);
        send_request(OP_PUTM, line);
      end
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Messages from the home
  // ==========================================================================

  function void on_response(eyd_tb_msg m);
    longint unsigned line;
    int              t;
    l2_state_e       st;
    t = int'(m.hdr.tid);
    if (dup_tid[t]) begin
      // a duplicate ends with its error response; a Data(S) to a sharer is dropped
      dup_tid[t]  = 0;
      tid_busy[t] = 0;
      outstanding--;
      if (m.hdr.opcode == OP_ERR_RSP) error_responses++;
      return;
    end
    if (!tid_busy[t]) begin
      tb_error($sformatf("agent %0d got %s for tag 0x%02x it has not issued", id, m.show(), t));
      return;
    end
    line = tid_line[t];
    st   = state(line);

    // a Put of a fenced agent ends with an error response, not a Put-Ack
    if (m.hdr.opcode == OP_ERR_RSP && expect_errors && lines[line].tid == t &&
        (st == L2_MI_A || st == L2_EI_A || st == L2_SI_A || st == L2_II_A)) begin
      tid_busy[t] = 0;
      outstanding--;
      completed++;
      error_responses++;
      set(line, L2_I);
      return;
    end

    if (st != L2_IS_D && st != L2_IS_D_I && st != L2_IM_D && st != L2_SM_D && st != L2_IM_D_I) begin
      tb_error($sformatf("agent %0d got %s in state %s", id, m.show(), st.name()));
      return;
    end
    tid_busy[t] = 0;
    outstanding--;
    completed++;
    latency_sum += cycle - lines[line].issued_cycle;
    if (cycle - lines[line].issued_cycle > latency_max)
      latency_max = cycle - lines[line].issued_cycle;

    if (m.hdr.opcode == OP_ERR_RSP) begin
      error_responses++;
      if (!expect_errors) tb_error($sformatf("agent %0d got an error response: %s", id, m.show()));
      lines[line].store_pending = 0;
      lines[line].deferred = 0;
      set(line, L2_I);
      return;
    end
    if (m.hdr.opcode != OP_DATA_RSP) begin
      tb_error($sformatf("agent %0d response plane carried %s", id, m.show()));
      return;
    end
    if (m.hdr.addr != AddrW'(line << 6))
      tb_error($sformatf(
               "agent %0d data for tag 0x%02x names 0x%010h, request was 0x%010h",
               id,
               t,
               m.hdr.addr,
               line << 6
               ));

    if (!m.hdr.poison) golden.check_read(line, m.line, lines[line].issued_version, id);
    lines[line].data   = m.line;
    lines[line].poison = m.hdr.poison;
    lines[line].dirty  = 0;

    case (st)
      L2_IS_D: begin
        if (m.hdr.grant == GRANT_S) set(line, L2_S);
        else if (m.hdr.grant == GRANT_E) set(line, L2_E);
        else tb_error($sformatf("agent %0d GetS granted %0d", id, m.hdr.grant));
      end
      L2_IS_D_I: begin
        // the data serves one load; an E grant is handed back as owner
        if (m.hdr.grant == GRANT_S) begin
          set(line, L2_I);
        end else if (m.hdr.grant == GRANT_E) begin
          set(line, L2_EI_A);
          send_request(OP_PUTS, line);
        end else tb_error($sformatf("agent %0d GetS granted %0d", id, m.hdr.grant));
      end
      default: begin
        if (m.hdr.grant != GRANT_M)
          tb_error($sformatf("agent %0d GetM granted %0d", id, m.hdr.grant));
        set(line, L2_M);
        if (lines[line].store_pending) store_word(line);
        // the set was recalled meanwhile: one store, then the line goes back
        if (st == L2_IM_D_I) begin
          set(line, L2_MI_A);
          send_request(OP_PUTM, line);
        end
      end
    endcase
    lines[line].store_pending = 0;

    if (lines[line].deferred) begin
      lines[line].deferred = 0;
      on_forward(lines[line].defer_msg);
    end
  endfunction

  function void on_forward(eyd_tb_msg m);
    longint unsigned line;
    l2_state_e       st;
    int              op;
    line = m.addr() >> 6;
    st   = state(line);
    op   = int'(m.hdr.opcode);

    if (hold_line.exists(line) && op != OP_PUT_ACK) begin
      held.push_back(m);
      return;
    end

    if (pct_silence != 0 && op != OP_PUT_ACK && $urandom_range(99) < pct_silence) begin
      go_silent();
      return;
    end

    case (op)
      OP_PUT_ACK: begin
        if ((st == L2_MI_A || st == L2_EI_A || st == L2_SI_A || st == L2_II_A) &&
            int'(m.hdr.tid) != lines[line].tid && !put_ack_home_tid) begin
          tb_error($sformatf(
                   "agent %0d Put-Ack for 0x%010h carries tag 0x%02x, its Put had 0x%02x",
                   id,
                   line << 6,
                   m.hdr.tid,
                   lines[line].tid
                   ));
        end else if (st == L2_MI_A || st == L2_EI_A || st == L2_SI_A || st == L2_II_A) begin
          tid_busy[lines[line].tid] = 0;
          outstanding--;
          completed++;
          latency_sum += cycle - lines[line].issued_cycle;
          if (cycle - lines[line].issued_cycle > latency_max)
            latency_max = cycle - lines[line].issued_cycle;
          set(line, L2_I);
        end else
          tb_error($sformatf("agent %0d Put-Ack for 0x%010h in %s", id, line << 6, st.name()));
      end

      OP_INV: begin
        case (st)
          L2_I, L2_II_A, L2_IM_D, L2_IS_D_I, L2_IM_D_I: ;
          L2_S: set(line, L2_I);
          L2_SI_A: set(line, L2_II_A);
          L2_IS_D: set(line, L2_IS_D_I);
          L2_SM_D: set(line, L2_IM_D);
          default: begin
            tb_error($sformatf("agent %0d Inv for 0x%010h in %s", id, line << 6, st.name()));
            return;
          end
        endcase
        // a sharer has no data to give, so the home must drop this
        if (pct_fault != 0 && $urandom_range(99) < pct_fault) begin
          eyd_tb_msg bad;
          bad = make_msg(OP_DATA, id, int'(m.hdr.tid), line << 6);
          for (int k = 0; k < 16; k++) bad.line[32*k+:32] = $urandom;
          bad.hdr.dirty = 1;
          injected[FAULT_SHARER_DATA]++;
          rsp_tx.send(bad);
        end
        send_response(OP_INV_ACK, m, 0);
      end

      OP_FWD_GETS, OP_FWD_GETM: begin
        case (st)
          L2_IS_D, L2_IS_D_I, L2_IM_D, L2_SM_D, L2_IM_D_I: begin
            // the forward overtook our own data: answer it once the data is in
            if (lines[line].deferred)
              tb_error($sformatf("agent %0d second forward deferred on 0x%010h", id, line << 6));
            lines[line].deferred  = 1;
            lines[line].defer_msg = m;
          end
          L2_E, L2_M: begin
            if (op == OP_FWD_GETM && clean_ack && !lines[line].dirty)
              send_response(OP_INV_ACK, m, 0);
            else send_response(OP_DATA, m, 1);
            set(line, op == OP_FWD_GETS ? L2_S : L2_I);
          end
          L2_MI_A, L2_EI_A: begin
            if (op == OP_FWD_GETM && clean_ack && !lines[line].dirty)
              send_response(OP_INV_ACK, m, 0);
            else send_response(OP_DATA, m, 1);
            set(line, op == OP_FWD_GETS ? L2_SI_A : L2_II_A);
          end
          default:
          tb_error($sformatf("agent %0d %s for 0x%010h in %s", id, op_name(op), line << 6, st.name()
                   ));
        endcase
      end

      OP_INV_SET: on_inv_set(m);

      default: tb_error($sformatf("agent %0d forward plane carried %s", id, m.show()));
    endcase
  endfunction

  // Every line of the named slice and set is given up. M data goes back in
  // one Inv-Set data message per line, then one ack closes the recall.
  function void on_inv_set(eyd_tb_msg m);
    longint unsigned hit[$];
    eyd_tb_msg       r;
    foreach (lines[l])
      if (slice_index(l << 6) == int'(m.hdr.inv_slice) &&
          set_of(AddrW'(l << 6), sets) == SetW'(m.hdr.inv_set))
        hit.push_back(l);
    foreach (hit[i]) begin
      longint unsigned line;
      line = hit[i];
      case (state(line))
        L2_M, L2_MI_A: begin
          r = make_msg(OP_INV_SET_DATA, id, int'(m.hdr.tid), line << 6);
          r.line = lines[line].data;
          r.hdr.poison = lines[line].poison;
          rsp_tx.send(r);
          lines[line].dirty = 0;
          set(line, state(line) == L2_M ? L2_I : L2_II_A);
        end
        L2_S, L2_E: set(line, L2_I);
        L2_EI_A, L2_SI_A: set(line, L2_II_A);
        L2_IS_D: set(line, L2_IS_D_I);
        L2_IM_D, L2_SM_D: set(line, L2_IM_D_I);
        default: ;
      endcase
    end
    inv_sets++;
    r = make_msg(OP_INV_SET_ACK, id, int'(m.hdr.tid), 0);
    rsp_tx.send(r);
  endfunction

  function void release_line(longint unsigned line);
    eyd_tb_msg keep[$];
    eyd_tb_msg m;
    hold_line.delete(line);
    keep = held;
    held.delete();
    foreach (keep[i]) begin
      m = keep[i];
      if ((m.addr() >> 6) == line) on_forward(m);
      else held.push_back(m);
    end
  endfunction

  // ==========================================================================
  // Processes
  // ==========================================================================

  task run_inbound();
    eyd_tb_msg f;
    eyd_tb_msg r;
    forever begin
      @(negedge clk_vif.clk);
      // forwards first: a forward taken in the same cycle as our data is
      // deferred by its state and replayed after the data
      while (!silent && fwd_box.try_get(f)) on_forward(f);
      while (!silent && rsp_box.try_get(r)) on_response(r);
      if (silent) begin
        while (fwd_box.try_get(f));
        while (rsp_box.try_get(r));
      end
    end
  endtask

  function void random_op();
    longint unsigned line;
    int              r;
    line = pool[$urandom_range(pool.size()-1)];
    if (transient(line)) return;
    if (pct_fault != 0 && $urandom_range(99) < pct_fault) begin
      if (state(line) == L2_I && $urandom_range(1)) send_stale_put(line);
      else send_unexpected();
      ops_done++;
      return;
    end
    r = $urandom_range(99);
    if (r < pct_load) load(line);
    else if (r < pct_load + pct_store) store(line);
    else evict(line);
    ops_done++;
  endfunction

  task run_random(longint unsigned count);
    longint unsigned target;
    longint unsigned last_done;
    longint unsigned last_change;
    target = ops_done + count;
    last_done = ops_done;
    last_change = cycle;
    while (ops_done < target && !stop && !silent) begin
      @(negedge clk_vif.clk);
      if (outstanding < max_outstanding && clk_vif.rst_n) random_op();
      repeat ($urandom_range(max_gap)) @(negedge clk_vif.clk);
      if (ops_done != last_done || !clk_vif.rst_n) begin
        last_done   = ops_done;
        last_change = cycle;
      end else if (cycle - last_change > stall_limit) begin
        tb_error($sformatf(
                 "agent %0d made no progress for %0d cycles with %0d requests open",
                 id,
                 stall_limit,
                 outstanding
                 ));
        break;
      end
    end
  endtask

  // write back and drop every line of a range, for software-flushed DMA
  task flush_range(longint unsigned first_line, longint unsigned last_line);
    longint unsigned ls[$];
    foreach (lines[l]) if (l >= first_line && l <= last_line) ls.push_back(l);
    foreach (ls[i]) begin
      do @(negedge clk_vif.clk); while (transient(ls[i]));
      if (state(ls[i]) == L2_S) begin
        set(ls[i], L2_SI_A);
        send_request(OP_PUTS, ls[i]);
      end else evict(ls[i]);
    end
    foreach (ls[i]) while (state(ls[i]) != L2_I) @(negedge clk_vif.clk);
  endtask

  task drain(int limit);
    int waited;
    if (silent) return;
    waited = 0;
    while ((outstanding != 0 || rsp_tx.pending != 0 || req_tx.pending != 0) && waited < limit) begin
      @(negedge clk_vif.clk);
      waited++;
    end
    if (outstanding != 0)
      tb_error($sformatf(
               "agent %0d still has %0d requests open after %0d cycles", id, outstanding, limit));
  endtask
endclass
