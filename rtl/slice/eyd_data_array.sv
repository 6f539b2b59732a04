// ============================================================================
// eyd_data_array.sv : two-bank line data array with SECDED
// ============================================================================

module eyd_data_array
  import eyd_pkg::*;
#(
    parameter int unsigned Sets = SetsFull
) (
    input logic             clk,
    input logic             rst_n,
          eyd_data_if.array data
);

  // ==========================================================================
  // Geometry
  // ==========================================================================

  localparam int unsigned NumBanks = 2;
  localparam int unsigned SetIdxW = $clog2(Sets);
  localparam int unsigned BankDepth = Sets / NumBanks * NumWays;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned WordsPerLine = LineW / DataWordW;
  localparam int unsigned StarveLimit = 16;
  localparam int unsigned StarveW = $clog2(StarveLimit + 1);

  // ==========================================================================
  // Encode
  // ==========================================================================

  // The fill line is taken in the cycle of its handshake and written in the
  // next, like every access. A poisoned write stores zeros with valid check
  // bits, so the stale or partial contents of a poisoned line never leave
  // the array again.
  logic [    LineW-1:0] fill_line;
  logic [    LineW-1:0] pipe_line;
  logic [LineCodeW-1:0] pipe_code;
  logic [LineCodeW-1:0] fill_code;

  always_ff @(posedge clk) begin
    fill_line <= data.fill_data;
  end

  assign pipe_line = data.pipe_wpoison ? '0 : data.pipe_wdata;

  for (genvar w = 0; w < WordsPerLine; w++) begin : g_enc
    logic [DataCheckW-1:0] pipe_check;
    logic [DataCheckW-1:0] fill_check;

    eyd_secded_enc #(
        .DataW (DataWordW),
        .CheckW(DataCheckW)
    ) u_pipe_enc (
        .data_i (pipe_line[w*DataWordW+:DataWordW]),
        .check_o(pipe_check)
    );

    eyd_secded_enc #(
        .DataW (DataWordW),
        .CheckW(DataCheckW)
    ) u_fill_enc (
        .data_i (fill_line[w*DataWordW+:DataWordW]),
        .check_o(fill_check)
    );

    assign pipe_code[w*DataCodeW+:DataCodeW] = {pipe_check, pipe_line[w*DataWordW+:DataWordW]};
    assign fill_code[w*DataCodeW+:DataCodeW] = {fill_check, fill_line[w*DataWordW+:DataWordW]};
  end

  // ==========================================================================
  // Bank access, decided a cycle ahead
  // ==========================================================================

  logic                 pipe_bank;
  logic                 fill_bank;
  logic [BankAddrW-1:0] pipe_addr;
  logic [BankAddrW-1:0] fill_addr;
  logic                 fill_take;

  assign pipe_bank = data.pipe_set[0];
  assign fill_bank = data.fill_set[0];
  assign pipe_addr = {data.pipe_set[SetIdxW-1:1], data.pipe_way};
  assign fill_addr = {data.fill_set[SetIdxW-1:1], data.fill_way};

  // set bits above the configured size are zero
  if (SetIdxW < SetW) begin : g_unused_set
    logic unused_set_hi;

    assign unused_set_hi = ^{data.pipe_set[SetW-1:SetIdxW], data.fill_set[SetW-1:SetIdxW]};
  end

  // The pipeline always wins its bank. A claim without a read or a write
  // (a merge write with nothing to merge) leaves the bank idle for a cycle.
  assign data.fill_ready = !(data.pipe_valid && (pipe_bank == fill_bank));
  assign fill_take       = data.fill_valid && data.fill_ready;

  logic [NumBanks-1:0][LineCodeW-1:0] bank_rdata;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic                 pipe_sel;
    logic                 fill_sel;
    logic                 en;
    logic                 we;
    logic [BankAddrW-1:0] addr;
    logic                 pipe_now;
    logic [LineCodeW-1:0] wdata;

    assign pipe_sel = data.pipe_valid && (pipe_bank == 1'(b));
    assign fill_sel = fill_take && (fill_bank == 1'(b));
    assign en       = pipe_sel ? (data.pipe_read || data.pipe_write) : fill_sel;
    assign we       = pipe_sel ? data.pipe_write : fill_sel;
    assign addr     = pipe_sel ? pipe_addr : fill_addr;

    // write data source of the access in this cycle
    always_ff @(posedge clk) begin
      if (!rst_n) pipe_now <= 1'b0;
      else pipe_now <= pipe_sel;
    end

    assign wdata = pipe_now ? pipe_code : fill_code;

    eyd_ram_1rw #(
        .Width(LineCodeW),
        .Depth(BankDepth)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(bank_rdata[b])
    );
  end

  // ==========================================================================
  // Read return
  // ==========================================================================

  // The line leaves as stored, and stage D2 checks and corrects it. The
  // macro output is valid for one cycle only, so D2 also keeps its copy.
  logic rd_now;
  logic rd_now_bank;
  logic rd_valid_q;
  logic rd_bank_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_now      <= 1'b0;
      rd_now_bank <= 1'b0;
      rd_valid_q  <= 1'b0;
      rd_bank_q   <= 1'b0;
    end else begin
      rd_now      <= data.pipe_valid && data.pipe_read;
      rd_now_bank <= pipe_bank;
      rd_valid_q  <= rd_now;
      if (rd_now) rd_bank_q <= rd_now_bank;
    end
  end

  assign data.rd_valid = rd_valid_q;
  assign data.rd_code  = bank_rdata[rd_bank_q];

  // ==========================================================================
  // Fill starvation
  // ==========================================================================

  logic [StarveW-1:0] starve_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      starve_count <= '0;
    end else if (!data.fill_valid || data.fill_ready) begin
      starve_count <= '0;
    end else if (starve_count != StarveW'(StarveLimit)) begin
      starve_count <= starve_count + 1'b1;
    end
  end

  assign data.fill_starved = (starve_count == StarveW'(StarveLimit));

endmodule
