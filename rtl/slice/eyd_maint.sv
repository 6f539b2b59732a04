// ============================================================================
// eyd_maint.sv : slice maintenance sequencer and patrol scrubber
// ============================================================================

module eyd_maint
  import eyd_pkg::*;
  import eyd_proto_pkg::*;
#(
    parameter int unsigned              Sets        = SetsFull,
    parameter logic        [SliceW-1:0] SliceId     = '0,
    parameter int unsigned              RecallSlots = 4
) (
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */  // only the scrub controls are read here
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // command from the register block
    input  logic                      mnt_valid,
    output logic                      mnt_ready,
    input  maint_op_e                 mnt_op,
    input  logic                      mnt_all,
    input  logic      [LineAddrW-1:0] mnt_start,
    input  logic      [LineAddrW-1:0] mnt_end,
    input  logic      [NumAgents-1:0] mnt_agents,
    /* verilator lint_off UNUSEDSIGNAL */  // set bits above the configured index width are ignored
    input  logic      [     SetW-1:0] mnt_set,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      mnt_done,

    // ops toward the arbiter, and their outcome at stage P
          eyd_chan_if.tx op_o,
    input logic          op_done,
    input logic          op_retry,
    input logic          scrub_read,

    // directory read stream from the pipeline, and the copy for software
    input  logic                  dir_valid,
    input  logic       [WayW-1:0] dir_way,
    /* verilator lint_off UNUSEDSIGNAL */  // dirty and poison bits do not steer the walk
    input  dir_entry_t            dir_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  sw_dir_valid,

    // set recalls requested at stage P
    input  logic            recall_valid,
    input  logic [SetW-1:0] recall_set,
    output logic            recall_ready,

    // tracker file and writeback buffer
    input logic [NumAgents-1:0] names_agent,
    input logic                 drained,

    output logic [31:0] scrub_count
);

  localparam int unsigned SetIdxW = $clog2(Sets);
  localparam int unsigned SlotW = (RecallSlots > 1) ? $clog2(RecallSlots) : 1;

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,  // choose the next step
    ST_ISSUE = 3'd1,  // op offered to the arbiter
    ST_WAIT  = 3'd2,  // op in the pipeline
    ST_SCAN  = 3'd3,  // directory read beats arriving
    ST_DRAIN = 3'd4   // command walked, waiting for recalls and writebacks
  } state_e;

  typedef enum logic [1:0] {
    JOB_RECALL = 2'd0,
    JOB_CMD    = 2'd1,
    JOB_SCRUB  = 2'd2
  } job_e;

  // what the step in flight was, so its completion moves the right cursor
  typedef enum logic [1:0] {
    STEP_LINE = 2'd0,
    STEP_SCAN = 2'd1,
    STEP_ONE  = 2'd2
  } step_e;

  function automatic logic [LineAddrW-1:0] line_of(logic [TagW-1:0] tag, logic [SetIdxW-1:0] set);
    return (LineAddrW'(tag) << SetIdxW) | LineAddrW'(set);
  endfunction

  function automatic logic [WayW-1:0] first_way(logic [NumWays-1:0] mask);
    logic [WayW-1:0] way;
    way = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (mask[w]) way = WayW'(w);
    end
    return way;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  state_e                                state;
  job_e                                  job;
  step_e                                 step;
  op_t                                   op_q;

  // command
  logic                                  cmd_active;
  maint_op_e                             cmd_op;
  logic                                  cmd_all;
  logic      [    LineAddrW:0]           cmd_line;
  logic      [    LineAddrW:0]           cmd_end;
  logic      [  NumAgents-1:0]           cmd_agents;
  logic      [      SetIdxW:0]           cmd_set;
  logic                                  cmd_scanned;
  logic      [    NumWays-1:0]           cmd_want;
  logic                                  cmd_walked;

  // scrubber
  logic      [   TimeoutW-1:0]           scrub_timer;
  logic                                  scrub_due;
  logic      [    SetIdxW-1:0]           scrub_set;
  logic                                  scrub_scanned;
  logic      [    NumWays-1:0]           scrub_want;

  logic      [    SetIdxW-1:0]           mnt_set_q;

  // directory scan buffer
  logic      [    NumWays-1:0][TagW-1:0] scan_tag;
  logic                                  want_way;

  // set recall queue
  logic      [RecallSlots-1:0]           rq_valid;
  logic      [RecallSlots-1:0][SetW-1:0] rq_set;
  logic      [      SlotW-1:0]           rq_slot;
  logic      [      SlotW-1:0]           rq_pick;
  logic      [      SlotW-1:0]           rq_cur;
  logic      [         WayW:0]           rq_way;
  logic                                  recall_known;
  logic      [      SlotW-1:0]           rq_free;
  logic                                  rq_has_free;

  // ==========================================================================
  // Step selection
  // ==========================================================================

  logic                                  cmd_per_line;
  logic                                  cmd_per_set;
  logic                                  cmd_single;
  logic                                  release_wait;
  logic                                  cmd_ready;
  logic                                  range_skip;
  logic      [    SetIdxW-1:0]           cmd_set_idx;
  logic                                  pick_recall;
  logic                                  pick_cmd;
  logic                                  pick_scrub;
  logic                                  rq_any;
  logic                                  cmd_set_empty;

  assign cmd_set_empty = cmd_scanned && (cmd_want == '0);

  assign cmd_per_line = (cmd_op inside {MNT_FLUSH, MNT_INVALIDATE}) && !cmd_all;
  assign cmd_per_set  = ((cmd_op inside {MNT_FLUSH, MNT_INVALIDATE, MNT_LOSS_CLEAR}) && cmd_all)
                        || (cmd_op == MNT_RELEASE);
  assign cmd_single = !cmd_per_line && !cmd_per_set;
  assign cmd_set_idx = cmd_set[SetIdxW-1:0];

  // A released agent may still be named by a tracker that is timing out.
  assign release_wait = (cmd_op == MNT_RELEASE) && ((names_agent & cmd_agents) != '0);
  assign cmd_ready = cmd_active && !cmd_walked && !release_wait;

  assign range_skip = cmd_per_line && (cmd_line <= cmd_end) && (slice_of(
      {cmd_line[LineAddrW-1:0], LineOffW'(0)}
  ) != SliceId);

  assign rq_any = (rq_valid != '0);
  assign pick_recall = (state == ST_IDLE) && rq_any;
  assign pick_cmd     = (state == ST_IDLE) && !rq_any && cmd_ready && !range_skip
                        && !(cmd_per_set && cmd_set_empty);
  assign pick_scrub = (state == ST_IDLE) && !rq_any && !cmd_ready && scrub_due;

  // the op a command step issues, or none when its walk has ended
  logic  cmd_step_valid;
  op_t   cmd_step;
  step_e cmd_step_kind;

  always_comb begin
    cmd_step          = '0;
    cmd_step.kind     = OPK_MAINT;
    cmd_step.opcode   = OpHome;
    cmd_step.source   = SourceNone;
    cmd_step.maint_op = cmd_op;
    cmd_step_valid    = 1'b0;
    cmd_step_kind     = STEP_ONE;

    // A maintenance op carries no response summary, so a release step names
    // the released agents in its missing field.
    if (cmd_op == MNT_RELEASE) cmd_step.rsp.missing = cmd_agents;

    if (cmd_per_line) begin
      cmd_step.line  = cmd_line[LineAddrW-1:0];
      cmd_step_valid = (cmd_line <= cmd_end);
      cmd_step_kind  = STEP_LINE;
    end else if (cmd_per_set) begin
      cmd_step_valid = (cmd_set < (SetIdxW + 1)'(Sets));
      if (cmd_op == MNT_LOSS_CLEAR) begin
        cmd_step.line = LineAddrW'(cmd_set_idx);
        cmd_step_kind = STEP_LINE;
      end else if (!cmd_scanned) begin
        cmd_step.maint_op = MNT_DIR_READ;
        cmd_step.line     = LineAddrW'(cmd_set_idx);
        cmd_step_kind     = STEP_SCAN;
      end else begin
        cmd_step.way  = first_way(cmd_want);
        cmd_step.line = line_of(scan_tag[first_way(cmd_want)], cmd_set_idx);
        cmd_step_kind = STEP_LINE;
      end
    end else begin
      cmd_step.line  = (cmd_op == MNT_SET_RECALL) ? line_of('1, mnt_set_q) : LineAddrW'(mnt_set_q);
      cmd_step_valid = 1'b1;
      if (cmd_op == MNT_DIR_READ) cmd_step_kind = STEP_SCAN;
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  logic scan_last;

  assign scan_last = dir_valid && (dir_way == WayW'(NumWays - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      job           <= JOB_CMD;
      step          <= STEP_ONE;
      cmd_active    <= 1'b0;
      cmd_walked    <= 1'b0;
      cmd_scanned   <= 1'b0;
      cmd_want      <= '0;
      cmd_set       <= '0;
      cmd_line      <= '0;
      cmd_op        <= MNT_FLUSH;
      cmd_all       <= 1'b0;
      cmd_end       <= '0;
      cmd_agents    <= '0;
      mnt_set_q     <= '0;
      scrub_scanned <= 1'b0;
      scrub_want    <= '0;
      scrub_set     <= '0;
      scrub_due     <= 1'b0;
      scrub_timer   <= '0;
      scrub_count   <= '0;
      rq_valid      <= '0;
      rq_slot       <= '0;
      rq_way        <= '0;
      mnt_done      <= 1'b0;
    end else begin
      mnt_done <= 1'b0;

      // scrub interval
      if (!cfg.scrub_enable || (cfg.scrub_interval == '0)) begin
        scrub_timer <= '0;
        scrub_due   <= 1'b0;
      end else if (scrub_timer >= cfg.scrub_interval - 1'b1) begin
        scrub_timer <= '0;
        scrub_due   <= 1'b1;
      end else begin
        scrub_timer <= scrub_timer + 1'b1;
      end

      // recall requests, one slot per set
      if (recall_valid && recall_ready && !recall_known) begin
        rq_valid[rq_free] <= 1'b1;
        rq_set[rq_free]   <= recall_set;
      end

      // command accepted
      if (mnt_valid && mnt_ready) begin
        cmd_active  <= 1'b1;
        cmd_walked  <= 1'b0;
        cmd_scanned <= 1'b0;
        cmd_want    <= '0;
        cmd_set     <= '0;
        cmd_line    <= {1'b0, mnt_start};
        cmd_op      <= mnt_op;
        cmd_all     <= mnt_all;
        cmd_end     <= {1'b0, mnt_end};
        cmd_agents  <= mnt_agents;
        mnt_set_q   <= mnt_set[SetIdxW-1:0];
      end

      // range walk past lines of other slices, one per cycle
      if (state == ST_IDLE && !rq_any && cmd_ready && range_skip) begin
        cmd_line <= cmd_line + 1'b1;
      end

      // a whole-cache walk moves on once a set has nothing left to do
      if (cmd_active && cmd_per_set && (cmd_op != MNT_LOSS_CLEAR) && cmd_set_empty) begin
        cmd_set     <= cmd_set + 1'b1;
        cmd_scanned <= 1'b0;
      end
      if (scrub_scanned && (scrub_want == '0)) begin
        scrub_set     <= (scrub_set == SetIdxW'(Sets - 1)) ? '0 : scrub_set + 1'b1;
        scrub_scanned <= 1'b0;
      end

      case (state)
        ST_IDLE: begin
          if (pick_recall) begin
            job     <= JOB_RECALL;
            step    <= STEP_ONE;
            rq_slot <= rq_cur;
            state   <= ST_ISSUE;
          end else if (pick_cmd) begin
            if (!cmd_step_valid) begin
              cmd_walked <= 1'b1;
              state      <= ST_DRAIN;
            end else begin
              job   <= JOB_CMD;
              step  <= cmd_step_kind;
              state <= ST_ISSUE;
            end
          end else if (pick_scrub && !(scrub_scanned && (scrub_want == '0))) begin
            job       <= JOB_SCRUB;
            step      <= scrub_scanned ? STEP_LINE : STEP_SCAN;
            scrub_due <= 1'b0;
            state     <= ST_ISSUE;
          end
        end

        ST_ISSUE: begin
          if (op_o.ready) state <= ST_WAIT;
        end

        ST_WAIT: begin
          if (op_retry) begin
            state <= ST_IDLE;
          end else if (op_done) begin
            state <= (step == STEP_SCAN) ? ST_SCAN : ST_IDLE;

            // the jobs share one scan buffer, so a new scan voids the other's
            if (step == STEP_SCAN && job == JOB_CMD) scrub_scanned <= 1'b0;
            if (step == STEP_SCAN && job == JOB_SCRUB) cmd_scanned <= 1'b0;
            case (job)
              JOB_RECALL: begin
                if (rq_way == (WayW + 1)'(NumWays)) begin
                  rq_valid[rq_slot] <= 1'b0;
                  rq_way            <= '0;
                end else begin
                  rq_way <= rq_way + 1'b1;
                end
              end
              JOB_CMD: begin
                if (cmd_per_line) begin
                  cmd_line <= cmd_line + 1'b1;
                end else if (cmd_per_set && (cmd_op == MNT_LOSS_CLEAR)) begin
                  cmd_set <= cmd_set + 1'b1;
                end else if (cmd_per_set && (step == STEP_LINE)) begin
                  cmd_want[op_q.way] <= 1'b0;
                end else if (cmd_single && (cmd_op != MNT_DIR_READ)) begin
                  cmd_walked <= 1'b1;
                  state      <= ST_DRAIN;
                end
              end
              default: begin
                // A scrub step whose line changed since the scan reads nothing.
                if (step == STEP_LINE) begin
                  scrub_want[op_q.way] <= 1'b0;
                  if (scrub_read) scrub_count <= scrub_count + 1'b1;
                end
              end
            endcase
          end
        end

        ST_SCAN: begin
          if (dir_valid) begin
            if (job == JOB_CMD) cmd_want[dir_way] <= want_way;
            else scrub_want[dir_way] <= want_way;
          end
          if (scan_last) begin
            if (job == JOB_CMD && cmd_single) begin
              cmd_walked <= 1'b1;
              state      <= ST_DRAIN;
            end else begin
              if (job == JOB_CMD) cmd_scanned <= 1'b1;
              else scrub_scanned <= 1'b1;
              state <= ST_IDLE;
            end
          end
        end

        ST_DRAIN: begin
          if (!cmd_active || !(cmd_op inside {MNT_FLUSH, MNT_INVALIDATE}) || drained) begin
            cmd_active <= 1'b0;
            mnt_done   <= cmd_active;
            state      <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Scan capture
  // ==========================================================================

  // Ways worth a step: valid ways for flush, invalidate and scrub, and ways
  // naming a released agent for the release sweep.
  always_comb begin
    want_way = (dir_entry.state != DIR_I);
    if ((job == JOB_CMD) && (cmd_op == MNT_RELEASE)) begin
      want_way = ((dir_entry.sharers & cmd_agents) != '0) ||
          (is_owned(dir_entry.state) && ((agent_bit(dir_entry.owner) & cmd_agents) != '0));
    end
    if (job == JOB_SCRUB) want_way = is_stable(dir_entry.state) && (dir_entry.state != DIR_I);
  end

  always_ff @(posedge clk) begin
    if ((state == ST_SCAN) && dir_valid) scan_tag[dir_way] <= dir_entry.tag;
  end

  // ==========================================================================
  // Recall queue
  // ==========================================================================

  always_comb begin
    recall_known = 1'b0;
    rq_has_free  = 1'b0;
    rq_free      = '0;
    rq_pick      = '0;
    for (int s = RecallSlots - 1; s >= 0; s--) begin
      if (rq_valid[s] && (rq_set[s] == recall_set)) recall_known = 1'b1;
      if (rq_valid[s]) rq_pick = SlotW'(s);
      if (!rq_valid[s]) begin
        rq_has_free = 1'b1;
        rq_free     = SlotW'(s);
      end
    end
  end

  assign recall_ready = rq_has_free || recall_known;

  // a recall in progress keeps its set until its broadcast is done
  assign rq_cur = (rq_way != '0) ? rq_slot : rq_pick;

  // ==========================================================================
  // Op toward the arbiter
  // ==========================================================================

  op_t scrub_step;
  op_t recall_step;

  always_comb begin
    // A set recall writes back the readable dirty ways one by one, then
    // broadcasts. Only the set index of its line is used, and the tag is all
    // ones. The tracker file never chains a recall tracker.
    recall_step          = '0;
    recall_step.kind     = OPK_MAINT;
    recall_step.opcode   = OpHome;
    recall_step.source   = SourceNone;
    recall_step.line     = line_of('1, rq_set[rq_cur][SetIdxW-1:0]);
    recall_step.way      = rq_way[WayW-1:0];
    recall_step.maint_op = (rq_way == (WayW + 1)'(NumWays)) ? MNT_SET_RECALL : MNT_RECALL_WAY;

    scrub_step           = '0;
    scrub_step.opcode    = OpHome;
    scrub_step.source    = SourceNone;
    if (scrub_scanned) begin
      scrub_step.kind = OPK_SCRUB;
      scrub_step.way  = first_way(scrub_want);
      scrub_step.line = line_of(scan_tag[first_way(scrub_want)], scrub_set);
    end else begin
      scrub_step.kind     = OPK_MAINT;
      scrub_step.maint_op = MNT_DIR_READ;
      scrub_step.line     = LineAddrW'(scrub_set);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) op_q <= '0;
    else if (state == ST_IDLE) begin
      if (pick_recall) op_q <= recall_step;
      else if (pick_cmd) op_q <= cmd_step;
      else op_q <= scrub_step;
    end
  end

  assign op_o.valid = (state == ST_ISSUE);
  assign op_o.msg   = op_q;

  assign mnt_ready    = !cmd_active;
  assign sw_dir_valid = dir_valid && (state == ST_SCAN) && (job == JOB_CMD) && cmd_single;

endmodule
