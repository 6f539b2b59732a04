// ============================================================================
// eyd_tb_backdoor.sv : backdoor into the slice tag and data RAM models
// ============================================================================

// Serves the requests posted by eyd_tb_inject in eyd_tb_pkg. Accesses take
// place at a falling edge, between the clock edges at which the RAM models
// read and write, so the design sees the new contents from the next edge on.
module eyd_tb_backdoor #(
    parameter int unsigned Sets = eyd_pkg::SetsLayout
);
  import eyd_pkg::*;
  import eyd_tb_pkg::*;

  localparam int unsigned DataDepth = Sets * NumWays / DataBanks;

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice

    // ========================================================================
    // Tag and directory rows
    // ========================================================================

    always @(negedge tb_eyd_llc.clk) begin
      if (backdoor_req && !backdoor_done && backdoor_slice == s &&
          (backdoor_op == BackdoorTagRead || backdoor_op == BackdoorTagFlip)) begin
        if (backdoor_index < 0 || backdoor_index >= int'(Sets)) begin
          tb_error($sformatf("backdoor: set %0d outside the tag RAM", backdoor_index));
        end else if (backdoor_op == BackdoorTagRead) begin
          backdoor_tag =
              tb_eyd_llc.u_dut.g_slice[s].u_slice.u_tag_pipe.u_tag_ram.u_ram.g_model.mem[
              backdoor_index];
        end else begin
          tb_eyd_llc.u_dut.g_slice[s].u_slice.u_tag_pipe.u_tag_ram.u_ram.g_model.mem[
              backdoor_index] ^= backdoor_tag;
        end
        backdoor_done = 1'b1;
      end
    end

    // ========================================================================
    // Data array banks
    // ========================================================================

    for (genvar b = 0; b < DataBanks; b++) begin : g_bank
      always @(negedge tb_eyd_llc.clk) begin
        if (backdoor_req && !backdoor_done && backdoor_slice == s && backdoor_bank == b &&
            (backdoor_op == BackdoorDataRead || backdoor_op == BackdoorDataFlip ||
             backdoor_op == BackdoorDataFind)) begin
          case (backdoor_op)
            BackdoorDataRead: begin
              backdoor_data =
                  tb_eyd_llc.u_dut.g_slice[s].u_slice.u_data_array.g_bank[b].u_ram.g_model.mem[
                  backdoor_index];
            end
            BackdoorDataFlip: begin
              tb_eyd_llc.u_dut.g_slice[s].u_slice.u_data_array.g_bank[b].u_ram.g_model.mem[
                  backdoor_index] ^= backdoor_data;
            end
            default: begin
              logic [LineCodeW-1:0] entry;
              int                   offset[LineW/DataWordW];
              backdoor_matches = 0;
              for (int i = 0; i < int'(DataDepth); i++) begin
                entry = tb_eyd_llc.u_dut.g_slice[s].u_slice.u_data_array.g_bank[b].u_ram.g_model.mem[
                    i];
                if (line_offsets(entry, backdoor_line, offset)) begin
                  backdoor_matches++;
                  backdoor_index  = i;
                  backdoor_offset = offset;
                end
              end
            end
          endcase
          backdoor_done = 1'b1;
        end
      end
    end
  end

  // an entry holds the line when every 64-bit word of the line is found in it
  function automatic bit line_offsets(logic [LineCodeW-1:0] entry, bit [LineW-1:0] line,
                                      output int offset[LineW/DataWordW]);
    int found;
    for (int k = 0; k < LineW / DataWordW; k++) begin
      found = -1;
      for (int o = 0; o + int'(DataWordW) <= int'(LineCodeW) && found < 0; o++)
        if (entry[o+:DataWordW] === line[DataWordW*k+:DataWordW]) found = o;
      if (found < 0) return 0;
      offset[k] = found;
    end
    return 1;
  endfunction

endmodule
