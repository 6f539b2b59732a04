// ============================================================================
// eyd_pipe_wd.sv : slice pipeline stages W and D2
// ============================================================================

module eyd_pipe_wd
  import eyd_pkg::*;
  import eyd_pipe_pkg::*;
  import eyd_proto_pkg::*;
#(
    parameter logic [SliceW-1:0] SliceId = '0
) (
    input logic clk,
    input logic rst_n,

    input logic pipe_adv,

    // stage W register and its next value from P
    input logic      w_valid,
    input pipe_ctl_t w_ctl,
    input logic      p_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the array controls are taken from P
    input pipe_ctl_t w_ctl_next,
    /* verilator lint_on UNUSEDSIGNAL */

    // line and fill buffer data, one cycle after the read in P
    eyd_trk_if.pipe_wd trk,
    eyd_mem_if.pipe_wd mem,
    eyd_data_if.pipe   data,
    eyd_wb_if.pipe_wd  wb,

    // toward the output queues
    output logic                fwd_push,
    output fwd_t                fwd_msg,
    output logic                rsp_push,
    output rsp_t                rsp_msg,
    output logic                dma_push,
    output dma_line_rsp_t       dma_msg,
    output close_t        [1:0] d2_close,

    // poison found after the set copy left P
    output logic merge_read_poison,
    output logic w_lb_poison,

    // errors
    output logic       data_err_valid,
    output err_event_t data_err_ev,
    output logic       buf_err_valid,
    output err_event_t buf_err_ev
);

  function automatic logic [LineW-1:0] byte_merge(logic [LineW-1:0] base, logic [LineW-1:0] over,
                                                  logic [LineBytes-1:0] mask);
    logic [LineW-1:0] line;
    for (int b = 0; b < LineBytes; b++) line[8*b+:8] = mask[b] ? over[8*b+:8] : base[8*b+:8];
    return line;
  endfunction

  // Only groups written whole are checked, because a partly written group
  // keeps stale bytes and their stale parity.
  function automatic logic [LineParW-1:0] parity_fails(
      logic [LineW-1:0] line, logic [LineParW-1:0] parity, logic [LineBytes-1:0] mask);
    logic [LineParW-1:0] fails;
    for (int g = 0; g < LineParW; g++) begin
      fails[g] = (mask[ParGroupBytes*g+:ParGroupBytes] == '1)
          && ((^line[ParGroupW*g+:ParGroupW]) != parity[g]);
    end
    return fails;
  endfunction

  localparam int unsigned ReadSyndW = DataWordIdxW + DataCheckW;

  // ==========================================================================
  // W: data array access
  // ==========================================================================

  logic [LineW-1:0] merge_data;
  logic             merge_poison;
  logic             merge_needed;
  logic             w_fresh;
  logic [LineW-1:0] fb_hold;
  logic             fb_hold_poison;
  logic             fb_hold_bad;
  logic [LineW-1:0] w_fb_data;
  logic             w_fb_poison;
  logic             w_fb_bad;
  logic [LineW-1:0] w_fmrg_data;
  logic             w_lb_bad;
  logic [LineW-1:0] w_wdata;
  logic             w_wpoison;
  logic             w_write;

  // The fill path reads its buffer on the same port whenever the pipeline
  // does not, so fill data is kept from the first cycle of a stalled W.
  always_ff @(posedge clk) begin
    if (!rst_n) w_fresh <= 1'b0;
    else w_fresh <= pipe_adv;
  end

  always_ff @(posedge clk) begin
    if (w_fresh) begin
      fb_hold        <= mem.fb_rd_data;
      fb_hold_poison <= mem.fb_rd_poison;
      fb_hold_bad    <= mem.fb_rd_bad;
    end
  end

  assign w_fb_data   = w_fresh ? mem.fb_rd_data : fb_hold;
  assign w_fb_poison = w_fresh ? mem.fb_rd_poison : fb_hold_poison;
  assign w_fb_bad    = w_fresh ? mem.fb_rd_bad : fb_hold_bad;
  assign w_fmrg_data = byte_merge(w_fb_data, trk.lb_rd_data, trk.lb_rd_mask);
  assign w_lb_bad    = parity_fails(trk.lb_rd_data, trk.lb_rd_parity, trk.lb_rd_mask) != '0;

  always_comb begin
    case (w_ctl.array_dsrc)
      DSRC_LBUF: begin
        w_wdata   = trk.lb_rd_data;
        w_wpoison = w_lb_bad;
      end
      DSRC_FILL: begin
        w_wdata   = w_fb_data;
        w_wpoison = w_fb_poison;
      end
      // fill poison counts only where a fill byte is kept
      DSRC_FMRG: begin
        w_wdata   = w_fmrg_data;
        w_wpoison = (w_fb_poison && !(&trk.lb_rd_mask)) || w_lb_bad;
      end
      DSRC_MERGE: begin
        w_wdata   = merge_data;
        w_wpoison = merge_poison;
      end
      default: begin
        w_wdata   = trk.lb_rd_data;
        w_wpoison = 1'b0;
      end
    endcase
  end

  // A merge write whose read found nothing to merge leaves the array alone.
  assign w_write = w_ctl.array_write && ((w_ctl.array_dsrc != DSRC_MERGE) || merge_needed);

  // A fill buffer parity error found by this read poisons the set write
  // like the line buffer check, but stays off the array write data.
  assign w_lb_poison = w_valid && w_write &&
                       ((w_lb_bad && (w_ctl.array_dsrc inside {DSRC_LBUF, DSRC_FMRG})) ||
                        (w_fb_bad && ((w_ctl.array_dsrc == DSRC_FILL) ||
                                      ((w_ctl.array_dsrc == DSRC_FMRG) && !(&trk.lb_rd_mask)))));

  // The array takes its controls a cycle ahead and registers them per macro
  // row, so the access of an op is decided as it moves from P to W and made
  // in its first cycle in W, whether W then stalls or not. The write data
  // belongs to that first cycle. A merge write finds out from the capture
  // in D2 in the same cycle whether it writes at all.
  logic merge_needed_next;
  logic next_write;
  logic next_read;
  logic w_read;

  assign next_write = w_ctl_next.array_write &&
                      ((w_ctl_next.array_dsrc != DSRC_MERGE) || merge_needed_next);
  assign next_read = w_ctl_next.array_read && !next_write;

  assign data.pipe_valid = p_valid && pipe_adv && (w_ctl_next.array_read || w_ctl_next.array_write);
  assign data.pipe_read = next_read;
  assign data.pipe_write = next_write;
  assign data.pipe_set = w_ctl_next.set;
  assign data.pipe_way = w_ctl_next.way;
  assign data.pipe_wdata = w_wdata;
  assign data.pipe_wpoison = w_wpoison;

  always_ff @(posedge clk) begin
    if (!rst_n) w_read <= 1'b0;
    else if (pipe_adv) w_read <= p_valid && next_read;
  end

  // Fill buffer entry free once its data is in the D2 register. A fill op
  // that restarts its request reads nothing and frees the entry here too.
  assign mem.op_done_valid = w_valid && pipe_adv &&
                             (w_ctl.op.kind inside {OPK_FILL_ERR, OPK_FILL_MRG});
  assign mem.op_done_trk = w_ctl.op.trk;

  // ==========================================================================
  // D2 register
  // ==========================================================================

  logic                      d2_valid;
  logic                      d2_read;
  /* verilator lint_off UNUSEDSIGNAL */  // array and buffer controls were used in W
  pipe_ctl_t                 d2_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [    LineW-1:0] d2_lb_data;
  logic      [ LineParW-1:0] d2_lb_parity;
  logic      [LineBytes-1:0] d2_lb_mask;
  logic      [    LineW-1:0] d2_fb_data;
  logic                      d2_fb_poison;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d2_valid <= 1'b0;
      d2_read  <= 1'b0;
    end else if (pipe_adv) begin
      d2_valid <= w_valid;
      d2_read  <= w_read;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_adv) begin
      d2_ctl       <= w_ctl;
      d2_lb_data   <= trk.lb_rd_data;
      d2_lb_parity <= trk.lb_rd_parity;
      d2_lb_mask   <= trk.lb_rd_mask;
      d2_fb_data   <= w_fb_data;
      d2_fb_poison <= w_fb_poison || w_fb_bad;
    end
  end

  // ==========================================================================
  // D2: data sources
  // ==========================================================================

  logic                 fire;
  logic [LineCodeW-1:0] w_code_hold;
  logic [LineCodeW-1:0] code_hold;
  logic [LineCodeW-1:0] d2_code;
  logic [    LineW-1:0] array_data;
  logic                 array_single;
  logic                 array_multi;
  logic                 array_valid;
  logic                 array_corrected;
  logic                 array_double;
  logic [ReadSyndW-1:0] array_syndrome;
  logic [ LineParW-1:0] lb_fails;
  logic                 lb_bad;
  logic [    LineW-1:0] array_merge;
  logic [    LineW-1:0] fill_merge;

  assign fire = d2_valid && pipe_adv;

  // The array returns the line in the cycle after the first cycle in W. If
  // W stalled, the line waits in the W hold until the op reaches D2, and a
  // stalled D2 keeps its own copy, because the op in W has read by then.
  always_ff @(posedge clk) begin
    if (data.rd_valid) w_code_hold <= data.rd_code;
  end

  assign d2_code = !w_fresh ? code_hold : (data.rd_valid ? data.rd_code : w_code_hold);

  always_ff @(posedge clk) begin
    if (w_fresh) code_hold <= d2_code;
  end

  eyd_data_dec u_data_dec (
      .code     (d2_code),
      .line     (array_data),
      .corrected(array_single),
      .double   (array_multi),
      .syndrome (array_syndrome)
  );

  assign array_valid     = d2_ctl.array_read && d2_read;
  assign array_corrected = array_valid && array_single;
  assign array_double    = array_valid && array_multi;
  assign lb_fails        = parity_fails(d2_lb_data, d2_lb_parity, d2_lb_mask);
  assign lb_bad          = d2_ctl.lb_read && (lb_fails != '0);
  assign array_merge     = byte_merge(array_data, d2_lb_data, d2_lb_mask);
  assign fill_merge      = byte_merge(d2_fb_data, d2_lb_data, d2_lb_mask);

  function automatic logic [LineW-1:0] line_of(
      data_src_e src, logic [LineW-1:0] array_line, logic [LineW-1:0] lb_line,
      logic [LineW-1:0] array_mrg, logic [LineW-1:0] fb_line, logic [LineW-1:0] fill_mrg);
    case (src)
      DSRC_ARRAY: return array_line;
      DSRC_LBUF:  return lb_line;
      DSRC_MERGE: return array_mrg;
      DSRC_FILL:  return fb_line;
      DSRC_FMRG:  return fill_mrg;
      default:    return '0;
    endcase
  endfunction

  function automatic logic poison_of(data_src_e src, logic array_bad, logic lb_parity_bad,
                                     logic fb_bad, logic lb_full);
    case (src)
      DSRC_ARRAY: return array_bad;
      DSRC_LBUF:  return lb_parity_bad;
      DSRC_MERGE: return array_bad || lb_parity_bad;
      DSRC_FILL:  return fb_bad;
      DSRC_FMRG:  return (fb_bad && !lb_full) || lb_parity_bad;
      default:    return 1'b0;
    endcase
  endfunction

  logic [LineW-1:0] rsp_line;
  logic [LineW-1:0] dma_line;
  logic [LineW-1:0] wb_line;

  assign rsp_line = line_of(
      d2_ctl.rsp_dsrc, array_data, d2_lb_data, array_merge, d2_fb_data, fill_merge
  );
  assign dma_line = line_of(
      d2_ctl.dma_rsp_dsrc, array_data, d2_lb_data, array_merge, d2_fb_data, fill_merge
  );
  assign wb_line = line_of(
      d2_ctl.wb_dsrc, array_data, d2_lb_data, array_merge, d2_fb_data, fill_merge
  );

  // ==========================================================================
  // D2: response assembly
  // ==========================================================================

  always_comb begin
    fwd_push       = fire && d2_ctl.fwd_valid;
    fwd_msg        = '0;
    fwd_msg.opcode = d2_ctl.fwd_opcode;
    fwd_msg.dest   = d2_ctl.fwd_dest;
    fwd_msg.tid    = {SliceId, d2_ctl.fwd_victim ? d2_ctl.vic_trk : d2_ctl.op.trk};

    // a Put-Ack answers the agent's own request, so it echoes the agent's tag
    if (d2_ctl.fwd_opcode == OP_PUT_ACK) fwd_msg.tid = d2_ctl.op.tid;

    // an Inv-Set names its slice and set and no line
    if (d2_ctl.fwd_opcode == OP_INV_SET) begin
      fwd_msg.inv_slice = SliceId;
      fwd_msg.inv_set   = d2_ctl.set;
    end else begin
      fwd_msg.addr = {d2_ctl.fwd_victim ? d2_ctl.vic_line : d2_ctl.op.line, LineOffW'(0)};
    end
  end

  always_comb begin
    rsp_push = fire && d2_ctl.rsp_valid;
    rsp_msg = '0;
    rsp_msg.opcode = d2_ctl.rsp_opcode;
    rsp_msg.dest = d2_ctl.rsp_dest;
    rsp_msg.tid = d2_ctl.op.tid;
    rsp_msg.grant = d2_ctl.rsp_grant;
    rsp_msg.poison = d2_ctl.rsp_poison ||
        poison_of(d2_ctl.rsp_dsrc, array_double, lb_bad, d2_fb_poison, &d2_lb_mask);
    rsp_msg.addr = {d2_ctl.op.line, LineOffW'(0)};
    rsp_msg.has_data = (d2_ctl.rsp_dsrc != DSRC_NONE);
    rsp_msg.data = rsp_msg.has_data ? rsp_line : '0;
    rsp_msg.parity = line_parity(rsp_msg.data);
    rsp_msg.dup_err = (d2_ctl.op.kind == OPK_ERR_RSP);
  end

  assign d2_close[0] = rsp_close_of(d2_valid, d2_ctl);
  assign d2_close[1] = ack_close_of(d2_valid, d2_ctl);

  always_comb begin
    dma_push = fire && d2_ctl.dma_rsp_valid;
    dma_msg = '0;
    dma_msg.write = d2_ctl.op.dma_write;
    dma_msg.port = d2_ctl.op.dma_port;
    dma_msg.slot = d2_ctl.op.dma_slot;
    dma_msg.poison = d2_ctl.dma_rsp_poison ||
        poison_of(d2_ctl.dma_rsp_dsrc, array_double, lb_bad, d2_fb_poison, &d2_lb_mask) ||
        (d2_ctl.array_write && (d2_ctl.array_dsrc inside {DSRC_LBUF, DSRC_FMRG}) && lb_bad) ||
        (d2_ctl.array_write && (d2_ctl.array_dsrc == DSRC_FMRG) && d2_fb_poison && !(&d2_lb_mask));
    dma_msg.error = d2_ctl.dma_rsp_error;
    dma_msg.data = (d2_ctl.dma_rsp_dsrc != DSRC_NONE) ? dma_line : '0;
    dma_msg.parity = line_parity(dma_msg.data);
  end

  assign wb.data_valid = fire && d2_ctl.wb_data;
  assign wb.data_id = d2_ctl.wb_id;
  assign wb.data_hold = d2_ctl.wb_hold;
  assign wb.data_dirty = d2_ctl.wb_dirty;
  assign wb.data_release = d2_ctl.wb_release;
  assign wb.data_keep = d2_ctl.wb_keep;
  assign wb.data = wb_line;
  assign wb.data_poison = d2_ctl.wb_poison || poison_of(
      d2_ctl.wb_dsrc, array_double, lb_bad, d2_fb_poison, &d2_lb_mask
  );

  // ==========================================================================
  // Merge register
  // ==========================================================================

  // Kept for the merge write two slots behind. A scrub rewrites only a
  // corrected line and leaves a line with a double-bit error to its readers.
  logic capture;
  logic capture_poison;

  assign capture        = fire && d2_ctl.merge_capture;
  assign capture_poison = (d2_ctl.op.kind != OPK_SCRUB) && (array_double || lb_bad);

  always_comb begin
    merge_needed_next = merge_needed;
    if (capture) begin
      merge_needed_next = (d2_ctl.op.kind == OPK_SCRUB) ? (array_corrected && !array_double) : 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) merge_needed <= 1'b0;
    else merge_needed <= merge_needed_next;
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      merge_data   <= (d2_ctl.op.kind == OPK_SCRUB) ? array_data : array_merge;
      merge_poison <= capture_poison;
    end
  end

  // The merge write is in P in the cycle of the capture, so P takes the
  // poison straight from the read.
  assign merge_read_poison = capture ? capture_poison : merge_poison;

  // ==========================================================================
  // Errors
  // ==========================================================================

  // a miss reads the victim way, so its error names the victim line
  logic [   LineAddrW-1:0] err_line;
  logic [DataWordIdxW-1:0] array_word;
  logic [  DataCheckW-1:0] array_check;
  logic                    err_has_source;

  assign err_line    = d2_ctl.array_victim ? d2_ctl.vic_line : d2_ctl.op.line;
  assign array_word  = array_syndrome[DataCheckW+:DataWordIdxW];
  assign array_check = array_syndrome[DataCheckW-1:0];

  assign err_has_source = has_requester(d2_ctl.op.kind, d2_ctl.op.opcode);

  always_comb begin
    data_err_valid          = fire && (array_corrected || array_double);
    data_err_ev             = '0;
    data_err_ev.cls         = array_double ? ERR_DATA_DOUBLE : ERR_DATA_CORRECTED;
    data_err_ev.source      = d2_ctl.op.source;
    data_err_ev.slice       = SliceId;
    data_err_ev.slice_valid = 1'b1;
    data_err_ev.addr        = {err_line, LineOffW'(0)};
    // word at bits 14:12, way at 11:8
    data_err_ev.syndrome    = SyndromeW'({array_word, d2_ctl.way, array_check});

    buf_err_valid           = fire && lb_bad;
    buf_err_ev              = '0;
    buf_err_ev.cls          = ERR_BUF_PARITY;
    buf_err_ev.source       = d2_ctl.op.source;
    buf_err_ev.source_valid = err_has_source;
    buf_err_ev.slice        = SliceId;
    buf_err_ev.slice_valid  = 1'b1;
    buf_err_ev.addr         = {d2_ctl.op.line, LineOffW'(0)};
    buf_err_ev.syndrome     = lb_fails;
  end

endmodule
