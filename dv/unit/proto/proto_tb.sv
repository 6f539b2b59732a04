// ============================================================================
// proto_tb.sv : directed protocol table checks for eyd_proto
// ============================================================================

module proto_tb;

  import eyd_pkg::*;

  localparam int unsigned Sets = SetsFull;
  localparam int unsigned SetIdxW = $clog2(Sets);
  localparam int unsigned Watchdog = 2000;

  // agents used by the cells
  localparam logic [AgentW-1:0] Req = 4'd1;
  localparam logic [AgentW-1:0] Other = 4'd2;
  localparam logic [AgentW-1:0] Third = 4'd3;
  localparam logic [AgentW-1:0] Gone = 4'd4;
  localparam logic [SourceW-1:0] DmaSrc = 4'd13;

  localparam logic [WayW-1:0] HitWay = 4'd5;
  localparam logic [WayW-1:0] VicWay = 4'd9;

  localparam logic [LineAddrW-1:0] LineA = 34'h0_1234_5678;
  localparam logic [LineAddrW-1:0] LineB = 34'h0_2345_6678;  // same set as LineA

  localparam logic [OpcodeW-1:0] OpHome = 8'h00;

  // ==========================================================================
  // Device under test and checker
  // ==========================================================================

  logic       clk;
  logic       rst_n;
  logic       chk_valid;
  proto_in_t  pin;
  proto_out_t pout;

  eyd_proto #(
      .Sets(Sets)
  ) dut (
      .in_i (pin),
      .out_o(pout)
  );

  eyd_proto_chk u_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(chk_valid),
      .in_i (pin),
      .out_o(pout)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycles;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > Watchdog) begin
      $display("TEST FAILED %s: watchdog after %0d cycles", test_name, cycles);
      $finish;
    end
  end

  // ==========================================================================
  // Stimulus and expectation helpers
  // ==========================================================================

  string       test_name;
  int unsigned cells;
  int unsigned failures;
  proto_out_t  exp;

  function automatic logic [NumAgents-1:0] bit_of(logic [AgentW-1:0] agent);
    return NumAgents'(1) << agent;
  endfunction

  function automatic logic [TagW-1:0] tag_of_line(logic [LineAddrW-1:0] line);
    return TagW'(line >> SetIdxW);
  endfunction

  function automatic dir_entry_t ent(dir_state_e state, logic [AgentW-1:0] owner,
                                     logic [NumAgents-1:0] sharers, logic dirty, logic poison,
                                     logic [LineAddrW-1:0] line = LineA);
    dir_entry_t e;
    e.tag     = tag_of_line(line);
    e.state   = state;
    e.owner   = owner;
    e.sharers = sharers;
    e.dirty   = dirty;
    e.poison  = poison;
    return e;
  endfunction

  function automatic dir_entry_t invalid_entry();
    dir_entry_t e;
    e       = '0;
    e.state = DIR_I;
    return e;
  endfunction

  // Fields that mean nothing while their valid bit is low are cleared before
  // the compare, so every remaining field must match exactly.
  function automatic proto_out_t norm(proto_out_t o);
    if (!o.dir_write) begin
      o.dir_way   = '0;
      o.dir_entry = '0;
    end
    if (!o.fwd_valid) begin
      o.fwd_opcode = '0;
      o.fwd_dest   = '0;
      o.fwd_victim = 1'b0;
    end
    if (!o.rsp_valid) begin
      o.rsp_opcode = '0;
      o.rsp_dest   = '0;
      o.rsp_poison = 1'b0;
      o.rsp_dsrc   = DSRC_NONE;
      if (!o.mem_read) o.rsp_grant = '0;
    end else if (o.rsp_opcode == OP_ERR_RSP) begin
      o.rsp_grant  = '0;
      o.rsp_poison = 1'b0;
      o.rsp_dsrc   = DSRC_NONE;
    end
    if (!o.dma_rsp_valid) begin
      o.dma_rsp_poison = 1'b0;
      o.dma_rsp_error  = 1'b0;
      o.dma_rsp_dsrc   = DSRC_NONE;
    end
    if (!o.wb_alloc) begin
      o.wb_victim = 1'b0;
      o.wb_hold   = 1'b0;
      o.wb_dirty  = 1'b0;
    end
    if (!o.wb_release) o.wb_keep = 1'b0;
    if (!o.wb_alloc && !o.wb_release) begin
      o.wb_dsrc   = DSRC_NONE;
      o.wb_poison = 1'b0;
    end
    if (!o.array_write) o.array_dsrc = DSRC_NONE;
    if (o.trk_action != TRK_PARK_RES) o.trk_resource = RES_VICTIM_TRK;
    if (o.trk_action != TRK_WAIT_RSP) begin
      o.trk_pending     = '0;
      o.trk_owner_valid = 1'b0;
    end
    if (!o.trk_owner_valid) o.trk_owner = '0;
    if (!o.vic_trk_alloc) begin
      o.vic_pending     = '0;
      o.vic_owner_valid = 1'b0;
    end
    if (!o.vic_owner_valid) o.vic_owner = '0;
    if (!o.err_valid) o.err_class = ERR_PARITY;
    return o;
  endfunction

  function automatic proto_in_t base_in(op_kind_e kind, logic [OpcodeW-1:0] opcode,
                                        logic [SourceW-1:0] source,
                                        logic [LineAddrW-1:0] line = LineA);
    proto_in_t in;
    in               = '0;
    in.op.kind       = kind;
    in.op.trk        = 6'd7;
    in.op.trk_valid  = 1'b1;
    in.op.opcode     = opcode;
    in.op.source     = source;
    in.op.tid        = 8'h5A;
    in.op.line       = line;
    in.op.has_data   = (opcode == OP_PUTM);
    in.hit_way       = HitWay;
    in.entry         = invalid_entry();
    in.victim_found  = 1'b1;
    in.victim_way    = VicWay;
    in.victim        = invalid_entry();
    in.vic_trk_avail = 1'b1;
    in.read_avail    = 1'b1;
    in.wb_avail      = 1'b1;
    in.recall_ready  = 1'b1;
    in.wb_recall_avail = 1'b1;
    return in;
  endfunction

  function automatic proto_in_t agent_in(logic [OpcodeW-1:0] opcode, dir_entry_t entry,
                                         logic [AgentW-1:0] source = Req);
    proto_in_t in;
    in       = base_in(OPK_REQ, opcode, SourceW'(source));
    in.hit   = (entry.state != DIR_I);
    in.entry = entry;
    return in;
  endfunction

  function automatic proto_in_t dma_in(logic write, logic coherent, logic full, dir_entry_t entry);
    proto_in_t in;
    in                  = base_in(OPK_DMA, write ? OP_DMA_WRITE : OP_DMA_READ, DmaSrc);
    in.op.dma_write     = write;
    in.op.dma_coherent  = coherent;
    in.op.dma_full_mask = full;
    in.op.has_data      = write;
    in.hit              = (entry.state != DIR_I);
    in.entry            = entry;
    return in;
  endfunction

  function automatic proto_in_t cpl_in(logic [OpcodeW-1:0] opcode, logic [SourceW-1:0] source,
                                       dir_entry_t entry, logic data_valid, logic data_dirty,
                                       logic [NumAgents-1:0] missing, logic req_fenced = 1'b0);
    proto_in_t in;
    in                         = base_in(OPK_COMPLETE, opcode, source);
    in.hit                     = (entry.state != DIR_I);
    in.entry                   = entry;
    in.op.rsp.timeout          = (missing != '0);
    in.op.rsp.missing          = missing;
    in.op.rsp.data_valid       = data_valid;
    in.op.rsp.data_dirty       = data_dirty;
    in.op.rsp.requester_fenced = req_fenced;
    return in;
  endfunction

  function automatic proto_in_t maint_in(op_kind_e kind, maint_op_e mop, dir_entry_t entry,
                                         logic with_trk);
    proto_in_t in;
    in              = base_in(kind, OpHome, SourceNone);
    in.op.maint_op  = mop;
    in.op.trk_valid = with_trk;
    in.hit          = (entry.state != DIR_I);
    in.entry        = entry;
    return in;
  endfunction

  // -- expected output builders, written from the protocol table ------------

  function automatic proto_out_t blank();
    proto_out_t o;
    o = '0;
    return o;
  endfunction

  function automatic proto_out_t e_dir(proto_out_t o, logic [WayW-1:0] way, dir_entry_t e);
    o.dir_write = 1'b1;
    o.dir_way   = way;
    o.dir_entry = e;
    return o;
  endfunction

  function automatic proto_out_t e_data(proto_out_t o, logic [AgentW-1:0] dest, grant_e grant,
                                        logic poison, data_src_e dsrc);
    o.rsp_valid  = 1'b1;
    o.rsp_opcode = OP_DATA_RSP;
    o.rsp_dest   = dest;
    o.rsp_grant  = grant;
    o.rsp_poison = poison;
    o.rsp_dsrc   = dsrc;
    if (dsrc == DSRC_ARRAY) o.array_read = 1'b1;
    return o;
  endfunction

  function automatic proto_out_t e_err(proto_out_t o, logic [AgentW-1:0] dest, err_class_e cls,
                                       logic retire = 1'b1);
    o.rsp_valid  = 1'b1;
    o.rsp_opcode = OP_ERR_RSP;
    o.rsp_dest   = dest;
    o.err_valid  = 1'b1;
    o.err_class  = cls;
    if (retire) o.trk_action = TRK_RETIRE;
    return o;
  endfunction

  function automatic proto_out_t e_fwd(proto_out_t o, opcode_e opcode, logic [NumAgents-1:0] dest,
                                       logic victim = 1'b0);
    o.fwd_valid  = 1'b1;
    o.fwd_opcode = opcode;
    o.fwd_dest   = dest;
    o.fwd_victim = victim;
    return o;
  endfunction

  function automatic proto_out_t e_wait(proto_out_t o, logic [NumAgents-1:0] pending,
                                        logic owner_valid = 1'b0, logic [AgentW-1:0] owner = '0);
    o.trk_action      = TRK_WAIT_RSP;
    o.trk_pending     = pending;
    o.trk_owner_valid = owner_valid;
    o.trk_owner       = owner;
    return o;
  endfunction

  function automatic proto_out_t e_dma(proto_out_t o, logic poison, data_src_e dsrc,
                                       logic error = 1'b0);
    o.dma_rsp_valid  = 1'b1;
    o.dma_rsp_poison = poison;
    o.dma_rsp_error  = error;
    o.dma_rsp_dsrc   = dsrc;
    if (dsrc == DSRC_ARRAY) o.array_read = 1'b1;
    return o;
  endfunction

  function automatic proto_out_t e_wb(proto_out_t o, logic victim, data_src_e dsrc, logic poison);
    o.wb_alloc  = 1'b1;
    o.wb_victim = victim;
    o.wb_dsrc   = dsrc;
    o.wb_poison = poison;
    if (dsrc == DSRC_ARRAY) o.array_read = 1'b1;
    return o;
  endfunction

  function automatic proto_out_t e_wb_hold(proto_out_t o, logic dirty, logic poison);
    o          = e_wb(o, 1'b1, dirty ? DSRC_ARRAY : DSRC_NONE, poison);
    o.wb_hold  = 1'b1;
    o.wb_dirty = dirty;
    return o;
  endfunction

  function automatic proto_out_t e_wb_release(proto_out_t o, logic keep, data_src_e dsrc,
                                              logic poison);
    o.wb_release = 1'b1;
    o.wb_keep    = keep;
    o.wb_dsrc    = dsrc;
    o.wb_poison  = poison;
    return o;
  endfunction

  function automatic proto_out_t e_awrite(proto_out_t o, data_src_e dsrc);
    o.array_write = 1'b1;
    o.array_dsrc  = dsrc;
    return o;
  endfunction

  function automatic proto_out_t e_trk(proto_out_t o, trk_action_e action,
                                       resource_e resource = RES_VICTIM_TRK);
    o.trk_action   = action;
    o.trk_resource = resource;
    return o;
  endfunction

  function automatic proto_out_t e_put_ack(proto_out_t o, logic [AgentW-1:0] dest);
    o = e_fwd(o, OP_PUT_ACK, bit_of(dest));
    o.trk_action = TRK_RETIRE;
    return o;
  endfunction

  // -- compare ---------------------------------------------------------------

  task automatic report_diff(proto_out_t got, proto_out_t want);
    if (got.dir_write != want.dir_write || got.dir_way != want.dir_way)
      $display(
          "  dir_write/way  got %0b/%0d want %0b/%0d",
          got.dir_write,
          got.dir_way,
          want.dir_write,
          want.dir_way
      );
    if (got.dir_entry != want.dir_entry)
      $display(
          "  dir_entry      got %s o%0d sh%03h d%0b p%0b want %s o%0d sh%03h d%0b p%0b",
          got.dir_entry.state.name(),
          got.dir_entry.owner,
          got.dir_entry.sharers,
          got.dir_entry.dirty,
          got.dir_entry.poison,
          want.dir_entry.state.name(),
          want.dir_entry.owner,
          want.dir_entry.sharers,
          want.dir_entry.dirty,
          want.dir_entry.poison
      );
    if (got.rrip_touch != want.rrip_touch)
      $display("  rrip_touch     got %0b want %0b", got.rrip_touch, want.rrip_touch);
    if ({got.fwd_valid, got.fwd_opcode, got.fwd_dest, got.fwd_victim}
        != {want.fwd_valid, want.fwd_opcode, want.fwd_dest, want.fwd_victim})
      $display(
          "  fwd            got %0b %02h %03h v%0b want %0b %02h %03h v%0b",
          got.fwd_valid,
          got.fwd_opcode,
          got.fwd_dest,
          got.fwd_victim,
          want.fwd_valid,
          want.fwd_opcode,
          want.fwd_dest,
          want.fwd_victim
      );
    if ({got.rsp_valid, got.rsp_opcode, got.rsp_dest, got.rsp_grant, got.rsp_poison, got.rsp_dsrc}
        != {want.rsp_valid, want.rsp_opcode, want.rsp_dest, want.rsp_grant, want.rsp_poison,
            want.rsp_dsrc})
      $display(
          "  rsp            got %0b %02h d%0d g%0d p%0b %s want %0b %02h d%0d g%0d p%0b %s",
          got.rsp_valid,
          got.rsp_opcode,
          got.rsp_dest,
          got.rsp_grant,
          got.rsp_poison,
          got.rsp_dsrc.name(),
          want.rsp_valid,
          want.rsp_opcode,
          want.rsp_dest,
          want.rsp_grant,
          want.rsp_poison,
          want.rsp_dsrc.name()
      );
    if ({got.dma_rsp_valid, got.dma_rsp_poison, got.dma_rsp_error, got.dma_rsp_dsrc}
        != {want.dma_rsp_valid, want.dma_rsp_poison, want.dma_rsp_error, want.dma_rsp_dsrc})
      $display(
          "  dma_rsp        got %0b p%0b e%0b %s want %0b p%0b e%0b %s",
          got.dma_rsp_valid,
          got.dma_rsp_poison,
          got.dma_rsp_error,
          got.dma_rsp_dsrc.name(),
          want.dma_rsp_valid,
          want.dma_rsp_poison,
          want.dma_rsp_error,
          want.dma_rsp_dsrc.name()
      );
    if ({got.mem_read, got.fill_merge} != {want.mem_read, want.fill_merge})
      $display(
          "  mem_read/merge got %0b/%0b want %0b/%0b",
          got.mem_read,
          got.fill_merge,
          want.mem_read,
          want.fill_merge
      );
    if ({got.wb_hold, got.wb_dirty, got.wb_release, got.wb_keep}
        != {want.wb_hold, want.wb_dirty, want.wb_release, want.wb_keep})
      $display(
          "  wb hold/release got h%0b d%0b r%0b k%0b want h%0b d%0b r%0b k%0b",
          got.wb_hold,
          got.wb_dirty,
          got.wb_release,
          got.wb_keep,
          want.wb_hold,
          want.wb_dirty,
          want.wb_release,
          want.wb_keep
      );
    if ({got.wb_alloc, got.wb_victim, got.wb_dsrc, got.wb_poison}
        != {want.wb_alloc, want.wb_victim, want.wb_dsrc, want.wb_poison})
      $display(
          "  wb             got %0b v%0b %s p%0b want %0b v%0b %s p%0b",
          got.wb_alloc,
          got.wb_victim,
          got.wb_dsrc.name(),
          got.wb_poison,
          want.wb_alloc,
          want.wb_victim,
          want.wb_dsrc.name(),
          want.wb_poison
      );
    if ({got.array_read, got.array_write, got.array_dsrc, got.merge_pending}
        != {want.array_read, want.array_write, want.array_dsrc, want.merge_pending})
      $display(
          "  array          got r%0b w%0b %s m%0b want r%0b w%0b %s m%0b",
          got.array_read,
          got.array_write,
          got.array_dsrc.name(),
          got.merge_pending,
          want.array_read,
          want.array_write,
          want.array_dsrc.name(),
          want.merge_pending
      );
    if ({got.trk_action, got.trk_resource, got.trk_pending, got.trk_owner_valid, got.trk_owner}
        != {want.trk_action, want.trk_resource, want.trk_pending, want.trk_owner_valid,
            want.trk_owner})
      $display(
          "  trk            got %s %s %03h %0b/%0d want %s %s %03h %0b/%0d",
          got.trk_action.name(),
          got.trk_resource.name(),
          got.trk_pending,
          got.trk_owner_valid,
          got.trk_owner,
          want.trk_action.name(),
          want.trk_resource.name(),
          want.trk_pending,
          want.trk_owner_valid,
          want.trk_owner
      );
    if ({got.vic_trk_alloc, got.vic_pending, got.vic_owner_valid, got.vic_owner}
        != {want.vic_trk_alloc, want.vic_pending, want.vic_owner_valid, want.vic_owner})
      $display(
          "  victim trk     got %0b %03h %0b/%0d want %0b %03h %0b/%0d",
          got.vic_trk_alloc,
          got.vic_pending,
          got.vic_owner_valid,
          got.vic_owner,
          want.vic_trk_alloc,
          want.vic_pending,
          want.vic_owner_valid,
          want.vic_owner
      );
    if ({got.err_valid, got.err_class} != {want.err_valid, want.err_class})
      $display(
          "  err            got %0b %s want %0b %s",
          got.err_valid,
          got.err_class.name(),
          want.err_valid,
          want.err_class.name()
      );
    if ({got.set_recall, got.set_invalidate, got.maint_done, got.maint_retry}
        != {want.set_recall, want.set_invalidate, want.maint_done, want.maint_retry})
      $display(
          "  recall/maint   got r%0b i%0b d%0b t%0b want r%0b i%0b d%0b t%0b",
          got.set_recall,
          got.set_invalidate,
          got.maint_done,
          got.maint_retry,
          want.set_recall,
          want.set_invalidate,
          want.maint_done,
          want.maint_retry
      );
  endtask

  // Applies the input on the falling edge and compares on the rising edge,
  // where the checker also samples it.
  task automatic check(string name, proto_in_t in, proto_out_t want, logic legal = 1'b1);
    proto_out_t got;
    @(negedge clk);
    pin       = in;
    chk_valid = legal;
    #1;
    got = norm(pout);
    cells++;
    if (got !== norm(want)) begin
      failures++;
      $display("cell %s: mismatch", name);
      report_diff(got, norm(want));
    end
    @(posedge clk);
    #1;
    chk_valid = 1'b0;
  endtask

  // ==========================================================================
  // Cells
  // ==========================================================================

  `include "proto_cells.svh"
  `include "proto_corner.svh"

  initial begin
    pin       = '0;
    chk_valid = 1'b0;
    cycles    = 0;
    cells     = 0;
    failures  = 0;
    rst_n     = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "proto_table";
    repeat (2) @(posedge clk);
    rst_n = 1'b1;

    case (test_name)
      "proto_table":  run_table();
      "proto_corner": run_corner();
      default: begin
        $display("TEST FAILED %s: unknown test", test_name);
        $finish;
      end
    endcase

    repeat (2) @(posedge clk);
    $display("%s: %0d cells checked, %0d failed", test_name, cells, failures);
    if (cells == 0) $display("TEST FAILED %s: no cells ran", test_name);
    else if (failures != 0)
      $display("TEST FAILED %s: %0d of %0d cells", test_name, failures, cells);
    else $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
