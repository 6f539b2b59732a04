// ============================================================================
// eyd_tb_tests_review.svh : unused header fields of inbound messages
// ============================================================================

  task run_review(output bit found);
    found = 1;
    case (name)
      "inv_set_ack_unaligned_addr": inv_set_ack_unaligned_addr();
      "unused_fields_random":       unused_fields_random();
      default:                      found = 0;
    endcase
  endtask

  function void fill_unused_fields(bit on);
    for (int a = 0; a < NumAgents; a++) begin
      env.req_tx[a].fill_unused = on;
      env.rsp_tx[a].fill_unused = on;
    end
    for (int p = 0; p < NumDmaPorts; p++) env.dma_tx[p].fill_unused = on;
  endfunction

  // ==========================================================================
  // inv_set_ack_unaligned_addr
  // ==========================================================================

  // An Inv-Set ack uses no address. Every agent sends its ack of a set
  // recall with address bits 5:0 not zero and random values in every other
  // unused field, and the Inv-Set data of the owner carries random unused
  // fields too. Every ack must end the agent's part of the recall: no
  // ERR_FORMAT, no forward timeout and no fence, and each agent is served
  // afterwards as before.
  task inv_set_ack_unaligned_addr();
    longint unsigned l     [$];
    longint unsigned other [$];
    array_place_t    place;
    bit              ok;
    bit [LineW-1:0]  agent_data;
    logic [31:0]     value;
    int              count;

    set_lines(2, 41, 64'h1_3579, 4, l);
    slice_lines(2, 64'h7_0080, NumAgents, other);
    bring_up();
    fill_unused_fields(1);

    phase = "filling the set";
    env.agent[0].store(l[0]);
    wait_state(0, l[0], L2_M, 3000);
    agent_data = env.agent[0].lines[l[0]].data;
    env.agent[1].load(l[1]);
    wait_state(1, l[1], L2_E, 3000);
    env.agent[2].load(l[2]);
    wait_state(2, l[2], L2_E, 3000);
    env.agent[9].load(l[2]);
    wait_state(9, l[2], L2_S, 3000);

    phase = "tag double-bit error";
    if (inject == null) inject = new();
    wait_cycles(50);
    inject.find_way(l[1], place, ok);
    if (!ok) return;
    inject.flip_tag(place, 2, 9);
    if (eyd_ref_config(CfgTagLost, 0, l[1] << 6) != 0) tb_error({"model: ", eyd_ref_error()});

    // the miss finds the error and waits for the recall, and the wait below
    // covers twice the forward timeout, so a dropped ack would fence its agent
    phase = "set recall";
    env.agent[5].load(l[3]);
    wait_idle(5, 10000);
    wait_cycles(2500);
    for (int a = 0; a < NumAgents; a++)
      if (env.agent[a].inv_sets != 1)
        tb_error($sformatf("agent %0d got %0d Inv-Set messages, expected 1", a,
                           env.agent[a].inv_sets));
    if (!env.mem[2].data.exists(l[0]) || env.mem[2].data[l[0]] != agent_data)
      tb_error($sformatf("memory of line 0x%010h lacks the M data returned by the set recall",
                         l[0] << 6));
    read_count(ERR_FORMAT, count);
    if (count != 0) tb_error($sformatf("ERR_COUNT[FORMAT] reads %0d after the recall", count));
    read_count(ERR_FWD_TIMEOUT, count);
    if (count != 0)
      tb_error($sformatf("ERR_COUNT[FWD_TIMEOUT] reads %0d after the recall", count));
    read_reg(REG_FENCE, value);
    if (value[11:0] != 0) tb_error($sformatf("FENCE.FENCED 0x%03h after the recall", value[11:0]));
    ecc_read_log(1);
    ecc_expect_status((32'h1 << ERR_TAG_DOUBLE) | (32'h1 << ERR_SET_LOSS));

    // every agent is still served, outside the recalled set
    phase = "every agent after the recall";
    for (int a = 0; a < NumAgents; a++) env.agent[a].load(other[a]);
    for (int a = 0; a < NumAgents; a++) wait_state(a, other[a], L2_E, 3000);
    finish(5000);
    ecc_expect_status((32'h1 << ERR_TAG_DOUBLE) | (32'h1 << ERR_SET_LOSS));
    figure = $sformatf("slice 2 set 41 way %0d recalled, every ack with address bits 5:0 set",
                       place.way);
  endtask

  // ==========================================================================
  // unused_fields_random
  // ==========================================================================

  // Random coherent traffic of four cores with coherent DMA on the same
  // lines, every inbound header carrying random values in the fields that
  // its opcode does not use. The run must match the model with no error
  // event and no fence.
  task unused_fields_random();
    longint unsigned shared_lines[$];
    longint unsigned base;

    bring_up();
    fill_unused_fields(1);
    env.backpressure(15);
    env.memory_latency(40, 160);

    phase = "traffic with random unused fields";
    base  = 64'h30_0000 >> 6;
    for (int k = 0; k < 40; k++) shared_lines.push_back(base + longint'(k));
    for (int a = 0; a < 4; a++) begin
      env.agent[a].pool = shared_lines;
      env.agent[a].max_outstanding = 3;
      env.agent[a].clean_ack = a[0];
    end
    joined = 0;
    for (int a = 0; a < 4; a++) begin
      automatic int k = a;
      fork
        begin
          env.agent[k].run_random(200 * length);
          joined++;
        end
      join_none
    end
    for (int p = 0; p < NumDmaPorts; p++) begin
      automatic int k = p;
      fork
        begin
          dma_random_bursts(k, 15 * length, base << 6, 40 * 64, 1);
          joined++;
        end
      join_none
    end
    while (joined != 4 + NumDmaPorts) @(negedge env.clk_vif.clk);
    finish(20000);
    check_no_errors("traffic with random unused fields");
    figure = $sformatf("%0d model checks", env.sb.calls);
  endtask
