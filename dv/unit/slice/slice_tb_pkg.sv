// ============================================================================
// slice_tb_pkg.sv : slice testbench helpers
// ============================================================================

package slice_tb_pkg;

  import eyd_pkg::*;

  // contents of a memory line that nobody has written yet
  function automatic logic [LineW-1:0] init_line(logic [LineAddrW-1:0] line);
    logic [LineW-1:0] data;
    for (int w = 0; w < LineW / 32; w++) begin
      data[32*w+:32] = {line[23:0], 8'(w)} ^ 32'h5a5a_0000;
    end
    return data;
  endfunction

  // a line written by an agent, distinct from every initial value
  function automatic logic [LineW-1:0] agent_line(logic [LineAddrW-1:0] line, int unsigned stamp);
    logic [LineW-1:0] data;
    for (int w = 0; w < LineW / 32; w++) begin
      data[32*w+:32] = {8'(stamp), line[15:0], 8'(w)} ^ 32'hc3c3_c3c3;
    end
    return data;
  endfunction

  function automatic msg_t make_msg(logic [OpcodeW-1:0] opcode, int unsigned agent,
                                    logic [TagIdW-1:0] tid, logic [PartW-1:0] part,
                                    logic [AddrW-1:0] addr, logic has_data, logic dirty,
                                    logic [LineW-1:0] data);
    msg_t msg;
    msg          = '0;
    msg.opcode   = opcode;
    msg.source   = SourceW'(agent);
    msg.tid      = tid;
    msg.part     = part;
    msg.dirty    = dirty;
    msg.addr     = addr;
    msg.has_data = has_data;
    msg.data     = has_data ? data : '0;
    msg.parity   = has_data ? line_parity(data) : '0;
    return msg;
  endfunction

endpackage
