// ============================================================================
// tb_common.svh : header packing and parity for top unit tests
// ============================================================================

// Header fields are placed from the documented bit positions, not from the
// RTL structs, so that a layout slip in either shows up as a mismatch.
function automatic logic [255:0] tb_hdr(input logic [7:0] op, input logic [3:0] src,
                                        input logic [7:0] tid, input logic [2:0] part,
                                        input logic [39:0] addr, input logic [12:0] len = 0,
                                        input logic [1:0] stream = 0, input logic mode = 0,
                                        input logic poison = 0, input logic dirty = 0,
                                        input logic [1:0] grant = 0);
  logic [255:0] h;
  h          = '0;
  h[7:0]     = op;
  h[11:8]    = src;
  h[23:16]   = tid;
  h[26:24]   = part;
  h[27]      = poison;
  h[28]      = dirty;
  h[30:29]   = grant;
  h[71:32]   = addr;
  h[84:72]   = len;
  h[86:85]   = stream;
  h[87]      = mode;
  return h;
endfunction

function automatic logic [7:0] tb_parity(input logic [255:0] d);
  logic [7:0] p;
  for (int g = 0; g < 8; g++) begin
    p[g] = 1'b0;
    for (int b = 0; b < 32; b++) p[g] ^= d[32*g+b];
  end
  return p;
endfunction

function automatic logic [255:0] tb_random_beat();
  logic [255:0] d;
  for (int i = 0; i < 8; i++) d[32*i+:32] = $urandom;
  return d;
endfunction
