// ============================================================================
// eyd_tb_apb.svh : APB4 register driver
// ============================================================================

class eyd_tb_apb;
  virtual eyd_apb_if vif;
  semaphore          lock;
  longint unsigned   last_edge;  // clock edge that ended the newest access phase
  eyd_tb_sb          sb;  // told of every FENCE_SET write, when set

  function new(virtual eyd_apb_if vif);
    this.vif = vif;
    lock = new(1);
  endfunction

  function void idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // Setup phase at one falling edge, access phase until pready. The model
  // holds its events for the window of a FENCE_SET write before the write
  // starts, so that the answers taken in that window can go either way.
  task transfer(bit write, logic [ApbAddrW-1:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                output bit slverr);
    int waited;
    bit fence_write;
    fence_write = write && addr == REG_FENCE_SET && sb != null;
    if (fence_write) begin
      sb.hold_for_fence();
      repeat (FenceWindow) @(negedge vif.clk);
    end
    lock.get(1);
    @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = wdata;
    vif.pstrb = write ? 4'hF : 4'h0;
    vif.pprot = 3'b001;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (!vif.pready && waited < 64);
    if (!vif.pready) tb_error($sformatf("APB transfer to 0x%04h got no pready", addr));
    last_edge = cycle;
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    if (write && addr == REG_EGRESS_TIMEOUT && sb != null && vif.pready && !vif.pslverr)
      sb.egress_limit = int'(wdata[15:0]);
    if (fence_write && vif.pready && !vif.pslverr) sb.fence_written(wdata[NumAgents-1:0], cycle);
    else if (fence_write) sb.fence_cancelled();
    @(negedge vif.clk);
    idle();
    lock.put(1);
  endtask

  task read(logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    bit err;
    transfer(1'b0, addr, '0, data, err);
    if (err) tb_error($sformatf("APB read of 0x%04h answered PSLVERR", addr));
  endtask

  task write(logic [ApbAddrW-1:0] addr, logic [31:0] data);
    logic [31:0] unused;
    bit          err;
    transfer(1'b1, addr, data, unused, err);
    if (err) tb_error($sformatf("APB write of 0x%04h answered PSLVERR", addr));
  endtask
endclass
