// ============================================================================
// eyd_tb_tests_ecc.svh : array errors, poison and scrubbing
// ============================================================================

  task run_ecc(output bit found);
    found = 1;
    case (name)
      "ecc_tag_single":            ecc_tag_single();
      "dr23_tag_error_dirty_reread": dr23_tag_error_dirty_reread();
      "ecc_data_single_hit":       ecc_data_single_hit();
      "ecc_data_double_hit":       ecc_data_double_hit();
      "ecc_dirty_victim_double":   ecc_dirty_victim_double();
      "ecc_dma_poison":            ecc_dma_poison();
      "ecc_scrub_latent":          ecc_scrub_latent();
      "ecc_scrub_traffic":         ecc_scrub_traffic();
      default:                     found = 0;
    endcase
  endtask

  // ==========================================================================
  // Error log records
  // ==========================================================================

  typedef struct {
    logic [31:0] info;
    logic [39:0] addr;
    logic [15:0] syndrome;
  } ecc_record_t;

  ecc_record_t  ecc_log[$];
  bit           ecc_overflow;
  eyd_tb_inject inject;

  // pop every record of the log FIFO into ecc_log
  task ecc_read_log(bit lost_allowed = 0);
    logic [31:0] status;
    logic [31:0] info;
    logic [31:0] alo;
    logic [31:0] ahi;
    logic [31:0] synd;
    read_reg(REG_ERR_LOG_STATUS, status);
    if (status[8]) begin
      ecc_overflow = 1;
      if (!lost_allowed) tb_error("error log lost a record (ERR_LOG_STATUS.OVERFLOW)");
    end
    for (int k = 0; k < int'(status[4:0]); k++) begin
      ecc_record_t r;
      read_reg(REG_ERR_LOG_INFO, info);
      read_reg(REG_ERR_LOG_ALO, alo);
      read_reg(REG_ERR_LOG_AHI, ahi);
      read_reg(REG_ERR_LOG_SYND, synd);
      if (!info[31]) begin
        tb_error($sformatf("ERR_LOG_INFO 0x%08h without VALID while COUNT was %0d", info, status[4:0]
                 ));
        break;
      end
      r.info = info;
      r.addr = {ahi[7:0], alo};
      r.syndrome = synd[15:0];
      ecc_log.push_back(r);
      tb_note($sformatf("error log: info 0x%08h address 0x%010h syndrome 0x%04h", r.info, r.addr,
                        r.syndrome));
      write_reg(REG_ERR_LOG_POP, 32'h1);
    end
  endtask

  // the records of one class, oldest first
  function automatic void ecc_records(err_class_e cls, ref ecc_record_t out[$]);
    out.delete();
    foreach (ecc_log[i]) if (ecc_log[i].info[4:0] == cls) out.push_back(ecc_log[i]);
  endfunction

  task ecc_expect_count(err_class_e cls, int expected);
    int value;
    read_count(cls, value);
    if (value != expected)
      tb_error($sformatf("ERR_COUNT[%s] reads %0d, expected %0d", cls.name(), value, expected));
  endtask

  // ERR_STATUS may hold the given classes and no other
  task ecc_expect_status(logic [31:0] allowed);
    logic [31:0] value;
    read_reg(REG_ERR_STATUS, value);
    if ((value & ~allowed) != 0)
      tb_error($sformatf("ERR_STATUS 0x%08h, only 0x%08h expected", value, allowed));
  endtask

  // one record of the class with the slice of the event
  task ecc_check_record(string what, err_class_e cls, int slice, ref ecc_record_t out[$],
                        input int expected);
    ecc_records(cls, out);
    if (out.size() != expected) begin
      tb_error($sformatf(
               "%s: %0d %s records in the error log, expected %0d",
               what,
               out.size(),
               cls.name(),
               expected
               ));
      return;
    end
    foreach (out[i])
      if (!out[i].info[18] || int'(out[i].info[17:16]) != slice)
        tb_error($sformatf(
                 "%s: %s record names slice %0d (valid %0d), expected %0d",
                 what,
                 cls.name(),
                 out[i].info[17:16],
                 out[i].info[18],
                 slice
                 ));
  endtask

  // data error syndrome: word, way and a nonzero SECDED syndrome
  function automatic void ecc_check_data_syndrome(string what, ecc_record_t r,
                                                  longint unsigned line, int word, int way);
    if (r.addr != 40'(line << 6))
      tb_error($sformatf("%s: logged address 0x%010h, line is 0x%010h", what, r.addr, line << 6));
    if (int'(r.syndrome[14:12]) != word || int'(r.syndrome[11:8]) != way || r.syndrome[7:0] == 0)
      tb_error($sformatf(
               "%s: syndrome 0x%04h, expected word %0d, way %0d and a nonzero SECDED syndrome",
               what,
               r.syndrome,
               word,
               way
               ));
  endfunction

  // ==========================================================================
  // Line preparation
  // ==========================================================================

  // the line ends in V, clean, with the memory data
  task ecc_clean_line(int agent_id, longint unsigned line);
    env.agent[agent_id].load(line);
    wait_state(agent_id, line, L2_E, 3000);
    env.agent[agent_id].evict(line);
    wait_state(agent_id, line, L2_I, 3000);
  endtask

  // the line ends in V, dirty, with the data the agent wrote
  task ecc_dirty_line(int agent_id, longint unsigned line, output bit [LineW-1:0] value);
    env.agent[agent_id].store(line);
    wait_state(agent_id, line, L2_M, 3000);
    value = env.agent[agent_id].lines[line].data;
    env.agent[agent_id].evict(line);
    wait_state(agent_id, line, L2_I, 3000);
  endtask

  task ecc_locate(longint unsigned line, bit [LineW-1:0] value, output array_place_t place,
                  output bit ok);
    if (inject == null) inject = new();
    // let the pipeline and its set bypass go idle first
    wait_cycles(50);
    inject.locate(line, value, place, ok);
  endtask

  task ecc_poison_model(longint unsigned line);
    if (eyd_ref_config(CfgPoison, 0, line << 6) != 0) tb_error({"model poison: ", eyd_ref_error()});
  endtask

  task ecc_dma(int port, bit write, longint unsigned addr, int length);
    env.dma[port].burst(write, 0, addr, length, 1);
    env.dma[port].drain(4000);
  endtask

  // ==========================================================================
  // Tag single-bit error
  // ==========================================================================

  // A single-bit tag error is corrected in the pipeline and written back:
  // the second access to the line logs nothing new.
  task ecc_tag_single();
    longint unsigned        l           [$];
    array_place_t           place;
    bit                     ok;
    ecc_record_t            rec         [$];
    logic            [31:0] value;

    slice_lines(2, 64'h2A5A_5A00, 1, l);
    bring_up();
    ecc_clean_line(0, l[0]);
    ecc_locate(l[0], env.mem[2].read_line(l[0] << 6), place, ok);
    if (!ok) return;

    // LLC-coherent DMA reads leave the V line and its entry unchanged
    phase = "tag single-bit error";
    inject.flip_tag(place, 3);
    env.dma[0].burst(0, 0, l[0] << 6, 64, 0);
    env.dma[0].drain(3000);
    ecc_expect_count(ERR_TAG_CORRECTED, 1);
    env.dma[0].burst(0, 0, l[0] << 6, 64, 0);
    env.dma[0].drain(3000);
    ecc_expect_count(ERR_TAG_CORRECTED, 1);

    // a second bit of the same entry, seen by an agent request
    inject.flip_tag(place, 17);
    env.agent[1].load(l[0]);
    wait_state(1, l[0], L2_E, 3000);
    ecc_expect_count(ERR_TAG_CORRECTED, 2);
    env.agent[1].evict(l[0]);
    wait_state(1, l[0], L2_I, 3000);
    env.agent[2].load(l[0]);
    wait_state(2, l[0], L2_E, 3000);
    ecc_expect_count(ERR_TAG_CORRECTED, 2);

    // both events logged with the set and way, two bits give two syndromes
    ecc_read_log();
    ecc_check_record("tag single-bit errors", ERR_TAG_CORRECTED, 2, rec, 2);
    if (rec.size() == 2) begin
      foreach (rec[i]) begin
        if (int'(rec[i].syndrome[11:8]) != place.way || rec[i].syndrome[6:0] == 0)
          tb_error($sformatf(
                   "ERR_TAG_CORRECTED syndrome 0x%04h, expected way %0d and a nonzero syndrome",
                   rec[i].syndrome,
                   place.way
                   ));
        if (int'((rec[i].addr >> 6) % longint'(sets)) != place.set)
          tb_error($sformatf(
                   "ERR_TAG_CORRECTED address 0x%010h does not name set %0d",
                   rec[i].addr,
                   place.set
                   ));
      end
      if (rec[0].syndrome[6:0] == rec[1].syndrome[6:0])
        tb_error($sformatf(
                 "tag bits 3 and 17 both logged SECDED syndrome 0x%02h", rec[0].syndrome[6:0]));
    end
    ecc_expect_status(32'h1 << ERR_TAG_CORRECTED);

    // the class is masked from the interrupt at reset
    read_reg(REG_IRQ_STATUS, value);
    if (value[0]) tb_error("IRQ_STATUS.ERROR set by a corrected tag error, which ERR_MASK masks");
    finish(5000);
    figure = $sformatf("slice 2 set %0d way %0d, syndromes 0x%04h 0x%04h", place.set, place.way,
                       rec.size() > 0 ? rec[0].syndrome : 16'h0,
                       rec.size() > 1 ? rec[1].syndrome : 16'h0);
  endtask

  // ==========================================================================
  // Tag double-bit error: set recall and set loss flag
  // ==========================================================================

  // Two ways of a set become unreadable, one holding a line that agent 0
  // has in M and one holding a line dirty in the LLC, while agents hold
  // the other lines of the set in E and S. The recall invalidates every
  // copy, writes the readable dirty line and the M data the owner returns
  // to memory, sets the loss flag, and every fill of the set is poisoned
  // until LOSS_CLEAR, including the lost dirty line.
  task dr23_tag_error_dirty_reread();
    longint unsigned                 l        [$];
    array_place_t                    place    [2];
    bit                              ok;
    bit              [  LineW-1:0]   agent_data;
    bit              [  LineW-1:0]   kept_data;
    bit              [  LineW-1:0]   lost_data;
    bit              [       15:0]   ways;
    ecc_record_t                     rec      [$];
    logic            [     31:0]     value;
    int                              polls;
    int                              set;
    int                              count;

    set = 77;
    set_lines(1, set, 64'h2A5A5, 7, l);
    bring_up();

    // l0 M in agent 0 and l3 V dirty are lost, l1 E in agent 1, l2 S in
    // agents 2 and 3, l6 V dirty stays readable
    phase = "filling the set";
    env.agent[0].store(l[0]);
    wait_state(0, l[0], L2_M, 3000);
    agent_data = env.agent[0].lines[l[0]].data;
    env.agent[1].load(l[1]);
    wait_state(1, l[1], L2_E, 3000);
    env.agent[2].load(l[2]);
    wait_state(2, l[2], L2_E, 3000);
    env.agent[3].load(l[2]);
    wait_state(3, l[2], L2_S, 3000);
    ecc_dirty_line(4, l[3], lost_data);
    ecc_dirty_line(9, l[6], kept_data);

    if (inject == null) inject = new();
    wait_cycles(50);
    inject.find_way(l[0], place[0], ok);
    if (!ok) return;
    inject.find_way(l[3], place[1], ok);
    if (!ok) return;
    phase = "tag double-bit errors";
    inject.flip_tag(place[0], 2, 9);
    inject.flip_tag(place[1], 4, 11);
    ways = 16'(1 << place[0].way) | 16'(1 << place[1].way);
    if (eyd_ref_config(CfgTagLost, 0, l[0] << 6) != 0) tb_error({"model: ", eyd_ref_error()});
    if (eyd_ref_config(CfgTagLost, 0, l[3] << 6) != 0) tb_error({"model: ", eyd_ref_error()});

    // a new line of the set finds the errors, waits for the recall and
    // misses; the log is read meanwhile, as one error may be seen by
    // several operations on the set
    log_running = 1;
    fork
      while (log_running) begin
        wait_cycles(60);
        ecc_read_log(1);
      end
    join_none
    env.agent[5].load(l[4]);
    wait_idle(5, 10000);
    wait_cycles(200);
    log_running = 0;
    wait_cycles(100);
    if (!env.agent[5].lines[l[4]].poison)
      tb_error("fill of a set with its loss flag set returned clean data");
    for (int a = 0; a < NumAgents; a++)
      if (env.agent[a].inv_sets != 1)
        tb_error($sformatf("agent %0d got %0d Inv-Set messages, expected 1", a,
                           env.agent[a].inv_sets));
    if (env.agent[0].state(l[0]) != L2_I || env.agent[1].state(l[1]) != L2_I ||
        env.agent[2].state(l[2]) != L2_I || env.agent[3].state(l[2]) != L2_I)
      tb_error("a private copy of a recalled line survived the set recall");

    // the M data returned by agent 0 and the readable dirty line reach memory
    if (!env.mem[1].data.exists(l[0]) || env.mem[1].data[l[0]] != agent_data)
      tb_error($sformatf("memory of line 0x%010h lacks the M data returned by the set recall",
                         l[0] << 6));
    if (!env.mem[1].data.exists(l[6]) || env.mem[1].data[l[6]] != kept_data)
      tb_error($sformatf("memory of line 0x%010h lacks its dirty LLC data after the set recall",
                         l[6] << 6));

    // Log: every tag read of the set is one ERR_TAG_DOUBLE event, then one
    // ERR_SET_LOSS. The slice holds one record at a time, so records of
    // events in quick succession may be lost, which OVERFLOW then shows.
    ecc_read_log(1);
    ecc_records(ERR_TAG_DOUBLE, rec);
    read_count(ERR_TAG_DOUBLE, count);
    if (count < 1 || rec.size() > count || (rec.size() < count && !ecc_overflow))
      tb_error($sformatf("%0d ERR_TAG_DOUBLE records, %0d counted, OVERFLOW %0d", rec.size(),
                         count, ecc_overflow));
    foreach (rec[i]) begin
      if (rec[i].addr != 40'(longint'(set) << 6))
        tb_error($sformatf("ERR_TAG_DOUBLE address 0x%010h, expected set %0d at bits 6 up",
                           rec[i].addr, set));
      if (!ways[rec[i].syndrome[11:8]])
        tb_error($sformatf("ERR_TAG_DOUBLE syndrome 0x%04h names none of the ways in 0x%04h",
                           rec[i].syndrome, ways));
      if (!rec[i].info[18] || rec[i].info[17:16] != 2'd1)
        tb_error($sformatf("ERR_TAG_DOUBLE record info 0x%08h does not name slice 1", rec[i].info));
    end
    ecc_records(ERR_SET_LOSS, rec);
    if (rec.size() > 1 || (rec.size() == 0 && !ecc_overflow))
      tb_error($sformatf("%0d ERR_SET_LOSS records for one recall", rec.size()));
    if (rec.size() == 1) begin
      if (!rec[0].info[18] || rec[0].info[17:16] != 2'd1)
        tb_error($sformatf("ERR_SET_LOSS record info 0x%08h does not name slice 1", rec[0].info));
      if (rec[0].addr != 40'(longint'(set) << 6))
        tb_error($sformatf("ERR_SET_LOSS address 0x%010h, expected set %0d at bits 6 up",
                           rec[0].addr, set));
      if (rec[0].syndrome != ways)
        tb_error($sformatf("ERR_SET_LOSS syndrome 0x%04h, expected way mask 0x%04h",
                           rec[0].syndrome, ways));
    end
    ecc_expect_count(ERR_SET_LOSS, 1);
    ecc_expect_status((32'h1 << ERR_TAG_DOUBLE) | (32'h1 << ERR_SET_LOSS));
    read_reg(REG_IRQ_STATUS, value);
    if (!value[0]) tb_error("IRQ_STATUS.ERROR clear after a set loss");

    // the flag stays until software clears it: the lost dirty line comes
    // back from memory poisoned, not with its old data
    phase = "loss flag";
    env.agent[6].load(l[3]);
    wait_idle(6, 3000);
    if (!env.agent[6].lines[l[3]].poison)
      tb_error("lost dirty line read back from memory without poison while the loss flag is set");
    env.agent[7].load(l[0]);
    wait_idle(7, 3000);
    if (!env.agent[7].lines[l[0]].poison)
      tb_error("fill of a recalled line returned clean data while the loss flag is set");
    write_reg(REG_MAINT_CMD, (32'(set) << 16) | (32'h2 << 8) | 32'(MNT_LOSS_CLEAR));
    polls = 0;
    do begin
      read_reg(REG_MAINT_STATUS, value);
      polls++;
    end while (!value[9] && polls < 500);
    if (!value[9]) tb_error("LOSS_CLEAR did not finish in slice 1");
    write_reg(REG_MAINT_STATUS, 32'h2 << 8);
    if (eyd_ref_config(CfgLossClear, 1, longint'(set)) != 0)
      tb_error({"model: ", eyd_ref_error()});
    env.agent[8].load(l[5]);
    wait_idle(8, 3000);
    if (env.agent[8].lines[l[5]].poison) tb_error("fill after LOSS_CLEAR returned poisoned data");
    finish(5000);
    figure = $sformatf("slice 1 set %0d ways 0x%04h unreadable, %0d ERR_TAG_DOUBLE events", set,
                       ways, count);
  endtask

  // ==========================================================================
  // Data errors on a hit
  // ==========================================================================

  // corrected data is returned, counted, logged and written back
  task ecc_data_single_hit();
    longint unsigned                 l      [$];
    array_place_t                    place;
    bit                              ok;
    bit                              written_back;
    int                              count;
    bit              [  LineW-1:0]   value;
    bit              [LineCodeW-1:0] entry;
    ecc_record_t                     rec    [$];

    slice_lines(3, 64'h2A5A_5B00, 1, l);
    bring_up();
    ecc_clean_line(0, l[0]);
    value = env.mem[3].read_line(l[0] << 6);
    ecc_locate(l[0], value, place, ok);
    if (!ok) return;

    phase = "data single-bit error";
    inject.flip_data(place, 5, 17);
    env.agent[1].load(l[0]);
    wait_state(1, l[0], L2_E, 3000);
    if (env.agent[1].lines[l[0]].poison) tb_error("corrected data returned with poison");
    if (env.agent[1].lines[l[0]].data != value) tb_error("corrected data differs from the line");
    ecc_expect_count(ERR_DATA_CORRECTED, 1);

    // The operation or the patrol scrubber writes the correction back, so a
    // second read may log the error again but must again return clean data.
    env.agent[1].evict(l[0]);
    wait_state(1, l[0], L2_I, 3000);
    env.agent[2].load(l[0]);
    wait_state(2, l[0], L2_E, 3000);
    if (env.agent[2].lines[l[0]].poison || env.agent[2].lines[l[0]].data != value)
      tb_error("second read of a corrected line differs from the line");
    read_count(ERR_DATA_CORRECTED, count);
    if (count < 1 || count > 2)
      tb_error($sformatf("ERR_COUNT[DATA_CORRECTED] reads %0d after two reads", count));
    inject.read_data(place, entry);
    written_back = entry[place.offset[5]+:DataWordW] == value[DataWordW*5+:DataWordW];

    ecc_read_log();
    ecc_records(ERR_DATA_CORRECTED, rec);
    if (rec.size() != count)
      tb_error($sformatf("%0d ERR_DATA_CORRECTED records for %0d counted", rec.size(), count));
    foreach (rec[i]) begin
      if (!rec[i].info[18] || rec[i].info[17:16] != 2'd3)
        tb_error($sformatf("ERR_DATA_CORRECTED info 0x%08h does not name slice 3", rec[i].info));
      ecc_check_data_syndrome("ERR_DATA_CORRECTED", rec[i], l[0], 5, place.way);
    end
    figure = $sformatf("%0d events for two reads, correction %s in the array after them", count,
                       written_back ? "written back" : "not yet written back");
    ecc_expect_status(32'h1 << ERR_DATA_CORRECTED);
    finish(5000);
  endtask

  // the requester's Data is poisoned and the log holds syndrome and address
  task ecc_data_double_hit();
    longint unsigned               l      [$];
    array_place_t                  place;
    bit                            ok;
    ecc_record_t                   rec    [$];
    logic            [     31:0]   value;

    slice_lines(0, 64'h2A5A_5C00, 1, l);
    bring_up();
    ecc_clean_line(0, l[0]);
    ecc_locate(l[0], env.mem[0].read_line(l[0] << 6), place, ok);
    if (!ok) return;

    phase = "data double-bit error";
    inject.flip_data(place, 2, 5, 40);
    ecc_poison_model(l[0]);
    env.agent[1].load(l[0]);
    wait_state(1, l[0], L2_E, 3000);
    if (!env.agent[1].lines[l[0]].poison) tb_error("Data of a double-bit data error not poisoned");
    ecc_expect_count(ERR_DATA_DOUBLE, 1);
    ecc_read_log();
    ecc_check_record("data double-bit error", ERR_DATA_DOUBLE, 0, rec, 1);
    if (rec.size() == 1) ecc_check_data_syndrome("ERR_DATA_DOUBLE", rec[0], l[0], 2, place.way);
    ecc_expect_status(32'h1 << ERR_DATA_DOUBLE);
    read_reg(REG_IRQ_STATUS, value);
    if (!value[0]) tb_error("IRQ_STATUS.ERROR clear after a double-bit data error");

    // the poison stays with the line
    env.agent[1].evict(l[0]);
    wait_state(1, l[0], L2_I, 3000);
    env.agent[2].load(l[0]);
    wait_state(2, l[0], L2_E, 3000);
    if (!env.agent[2].lines[l[0]].poison) tb_error("second read of a poisoned line was clean");
    finish(5000);
  endtask

  // ==========================================================================
  // Double-bit error on a dirty victim
  // ==========================================================================

  task ecc_dirty_victim_double();
    longint unsigned               l      [$];
    array_place_t                  place;
    bit                            ok;
    bit              [  LineW-1:0] value;
    ecc_record_t                   rec    [$];

    set_lines(0, 40, 64'h2A5A5, 17, l);
    bring_up();
    ecc_dirty_line(0, l[0], value);
    ecc_locate(l[0], value, place, ok);
    if (!ok) return;

    phase = "dirty victim with a double-bit error";
    inject.flip_data(place, 7, 0, 63);
    ecc_poison_model(l[0]);

    // sixteen new lines of the set push the only V line out
    env.agent[1].max_outstanding = 16;
    for (int k = 1; k <= 16; k++) env.agent[1].load(l[k]);
    wait_idle(1, 6000);
    wait_cycles(300);
    if (!env.mem[0].poison.exists(l[0]) || !env.mem[0].poison[l[0]])
      tb_error("dirty victim with a double-bit error was not written with WUSER poison");
    ecc_expect_count(ERR_DATA_DOUBLE, 1);

    // memory returns the poison with RUSER and the read is poisoned
    env.agent[2].load(l[0]);
    wait_idle(2, 3000);
    if (!env.agent[2].lines[l[0]].poison) tb_error("read of the poisoned victim returned clean data");
    ecc_expect_count(ERR_AXI_READ, 1);

    ecc_read_log();
    ecc_check_record("dirty victim", ERR_DATA_DOUBLE, 0, rec, 1);
    if (rec.size() == 1) ecc_check_data_syndrome("ERR_DATA_DOUBLE", rec[0], l[0], 7, place.way);
    ecc_check_record("poisoned refill", ERR_AXI_READ, 0, rec, 1);
    if (rec.size() == 1 && !rec[0].syndrome[2])
      tb_error($sformatf("ERR_AXI_READ syndrome 0x%04h lacks RUSER", rec[0].syndrome));
    ecc_expect_status((32'h1 << ERR_DATA_DOUBLE) | (32'h1 << ERR_AXI_READ));
    finish(8000);
  endtask

  // ==========================================================================
  // Poison and DMA
  // ==========================================================================

  // DMA read data carries the poison. A partial write keeps it and a full
  // write clears it, and the write ack reports the result.
  task ecc_dma_poison();
    longint unsigned               l       [$];
    array_place_t                  place   [3];
    bit                            ok;
    longint unsigned               seen;
    int                            count;

    slice_lines(1, 64'h2A5A_5D00, 3, l);
    bring_up();
    foreach (place[k]) begin
      ecc_clean_line(0, l[k]);
      ecc_locate(l[k], env.mem[1].read_line(l[k] << 6), place[k], ok);
      if (!ok) return;
    end
    foreach (place[k]) begin
      inject.flip_data(place[k], k, 1, 2);
      ecc_poison_model(l[k]);
    end

    // read, partial write, read, full write, read
    phase = "DMA over a poisoned line";
    seen = env.dma[0].poisoned;
    ecc_dma(0, 0, l[0] << 6, 64);
    if (env.dma[0].poisoned != seen + 1) tb_error("DMA read of a poisoned line returned clean");
    ecc_expect_count(ERR_DATA_DOUBLE, 1);
    ecc_dma(0, 1, (l[0] << 6) + 8, 8);
    if (env.dma[0].poisoned != seen + 2) tb_error("partial DMA write over poison acked clean");
    ecc_dma(0, 0, l[0] << 6, 64);
    if (env.dma[0].poisoned != seen + 3) tb_error("partial DMA write cleared the poison");
    ecc_dma(0, 1, l[0] << 6, 64);
    if (env.dma[0].poisoned != seen + 3) tb_error("full DMA write over poison acked poisoned");
    ecc_dma(0, 0, l[0] << 6, 64);
    if (env.dma[0].poisoned != seen + 3) tb_error("full DMA write left the line poisoned");
    env.agent[1].load(l[0]);
    wait_idle(1, 3000);
    if (env.agent[1].lines[l[0]].poison) tb_error("agent read after a full DMA write poisoned");

    // the error first met by a partial write, and by a full write
    phase = "DMA write over an undetected error";
    ecc_dma(1, 1, (l[1] << 6) + 40, 4);
    if (env.dma[1].poisoned != 1) tb_error("partial DMA write over a double-bit error acked clean");
    ecc_dma(2, 1, l[2] << 6, 64);
    if (env.dma[2].poisoned != 0) tb_error("full DMA write over a double-bit error acked poisoned");
    ecc_dma(2, 0, l[2] << 6, 64);
    if (env.dma[2].poisoned != 0) tb_error("read after a full DMA write poisoned");
    read_count(ERR_DATA_DOUBLE, count);
    if (count < 2)
      tb_error($sformatf("ERR_COUNT[DATA_DOUBLE] reads %0d after two detected errors", count));
    ecc_expect_status(32'h1 << ERR_DATA_DOUBLE);
    finish(5000);
  endtask

  // ==========================================================================
  // Patrol scrubber
  // ==========================================================================

  // A latent single-bit error in an idle line is found within one pass of
  // the scrubber, Sets x 16 x INTERVAL cycles, counted and logged.
  task ecc_scrub_latent();
    longint unsigned                 l       [$];
    array_place_t                    place;
    bit                              ok;
    bit              [  LineW-1:0]   value;
    bit              [LineCodeW-1:0] entry;
    ecc_record_t                     rec     [$];
    logic            [     31:0]     reg_value;
    longint unsigned                 start;
    longint unsigned                 bound;
    longint unsigned                 took;
    int                              count;
    int                              interval;

    interval = 16;
    set_lines(0, 128, 64'h2A5A5, 1, l);
    bring_up();
    ecc_clean_line(0, l[0]);
    value = env.mem[0].read_line(l[0] << 6);
    ecc_locate(l[0], value, place, ok);
    if (!ok) return;
    inject.flip_data(place, 3, 33);

    phase = "patrol scrub";
    write_reg(REG_SCRUB_CTRL, (32'(interval) << 16) | 32'h1);
    start = cycle;
    bound = longint'(sets) * NumWays * longint'(interval);
    count = 0;
    while (count == 0 && cycle - start <= bound + 200) begin
      wait_cycles(100);
      read_count(ERR_DATA_CORRECTED, count);
    end
    took = cycle - start;
    if (count == 0)
      tb_error($sformatf("latent single-bit error not found within %0d cycles, one scrub pass is %0d",
                         took, bound));
    read_reg(REG_SCRUB_STATUS, reg_value);
    if (reg_value[3:0] != 4'hF)
      tb_error($sformatf("SCRUB_STATUS.RUNNING 0x%01h with the scrubber enabled", reg_value[3:0]));
    read_reg(REG_SCRUB_COUNT, reg_value);
    if (reg_value == 0 || longint'(reg_value) > (cycle - start) / longint'(interval) + 1)
      tb_error($sformatf("SCRUB_COUNT[0] reads %0d after %0d cycles at INTERVAL %0d", reg_value,
                         cycle - start, interval));
    figure = $sformatf("found after %0d cycles (one pass %0d), SCRUB_COUNT[0] %0d", took, bound,
                       reg_value);
    write_reg(REG_SCRUB_CTRL, 32'(interval) << 16);
    wait_cycles(20);

    // corrected in the array, logged, and a read finds nothing new
    inject.read_data(place, entry);
    if (entry[place.offset[3]+:DataWordW] != value[DataWordW*3+:DataWordW])
      tb_error("scrubber left the flipped bit in the data array");
    ecc_read_log();
    ecc_check_record("scrubbed error", ERR_DATA_CORRECTED, 0, rec, 1);
    if (rec.size() == 1) ecc_check_data_syndrome("ERR_DATA_CORRECTED", rec[0], l[0], 3, place.way);
    env.agent[1].load(l[0]);
    wait_state(1, l[0], L2_E, 3000);
    ecc_expect_count(ERR_DATA_CORRECTED, 1);
    ecc_expect_status(32'h1 << ERR_DATA_CORRECTED);
    finish(5000);
  endtask

  // scrubbing at the shortest interval beside random traffic in every slice
  task ecc_scrub_traffic();
    longint unsigned        pool  [$];
    logic            [31:0] value;
    string                  text;

    for (int s = 0; s < NumSlices; s++) slice_lines(s, 64'h2A5A_6000, 10, pool);
    bring_up();
    watch_completion();
    write_reg(REG_SCRUB_CTRL, (32'd16 << 16) | 32'h1);
    env.backpressure(20);
    env.memory_latency(40, 160);
    for (int a = 0; a < NumCores; a++) begin
      env.agent[a].pool = pool;
      env.agent[a].max_outstanding = 1 + $urandom_range(4);
    end
    phase  = "traffic beside the scrubber";
    joined = 0;
    for (int a = 0; a < NumCores; a++) begin
      automatic int k = a;
      fork
        begin
          env.agent[k].run_random(400);
          joined++;
        end
      join_none
    end
    while (joined != NumCores) @(negedge env.clk_vif.clk);
    finish(20000);
    check_no_errors("scrubbing beside traffic");
    text = "";
    for (int s = 0; s < NumSlices; s++) begin
      read_reg(REG_SCRUB_COUNT + 16'(4 * s), value);
      if (value == 0) tb_error($sformatf("SCRUB_COUNT[%0d] did not advance", s));
      text = {text, $sformatf(" %0d", value)};
    end
    figure = $sformatf("%0d cycles, SCRUB_COUNT%s", cycle, text);
  endtask
