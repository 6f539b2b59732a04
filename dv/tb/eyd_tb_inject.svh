// ============================================================================
// eyd_tb_inject.svh : array error injection through the RAM backdoor
// ============================================================================

typedef enum int {
  BackdoorTagRead,
  BackdoorTagFlip,
  BackdoorDataRead,
  BackdoorDataFlip,
  BackdoorDataFind
} backdoor_op_e;

localparam int unsigned DataBanks = 2;
localparam int unsigned TagRowW   = NumWays * DirCodeW;
localparam int unsigned LineWords = LineW / DataWordW;
localparam int unsigned StateW    = $bits(dir_state_e);

// ============================================================================
// Request to eyd_tb_backdoor, served at the next falling edge
// ============================================================================

backdoor_op_e       backdoor_op;
int                 backdoor_slice;
int                 backdoor_bank;
int                 backdoor_index;
int                 backdoor_matches;
int                 backdoor_offset  [LineWords];
bit [TagRowW-1:0]   backdoor_tag;  // row read, or bits to flip
bit [LineCodeW-1:0] backdoor_data;  // entry read, or bits to flip
bit [LineW-1:0]     backdoor_line;  // line searched for
bit                 backdoor_req;
bit                 backdoor_done;

// where a line sits in the arrays of its slice
typedef struct {
  int slice;
  int set;
  int way;
  int tag_lsb;  // row bit of tag bit 0 of the way's entry
  int bank;
  int index;
  int offset[LineWords];  // entry bit of data bit 0 of each 64-bit word
} array_place_t;

// ============================================================================
// Injection helper
// ============================================================================

class eyd_tb_inject;
  semaphore lock;

  function new();
    lock = new(1);
  endfunction

  task automatic access(backdoor_op_e op, int slice, int bank, int index);
    lock.get(1);
    backdoor_op    = op;
    backdoor_slice = slice;
    backdoor_bank  = bank;
    backdoor_index = index;
    backdoor_done  = 0;
    backdoor_req   = 1;
    wait (backdoor_done);
    backdoor_req = 0;
    lock.put(1);
  endtask

  // The way of a line is found by its tag in the row of its set. The
  // entry must not be invalid and must lie inside one way's code word.
  task automatic find_way(longint unsigned line, ref array_place_t place, output bit ok);
    logic [TagW-1:0] tag;
    int              hits;
    int              low;
    place.slice = slice_index(line << 6);
    place.set   = int'(set_of(AddrW'(line << 6), sets));
    tag         = tag_of(AddrW'(line << 6), sets);
    access(BackdoorTagRead, place.slice, 0, place.set);
    hits = 0;
    for (int o = DirEntryW - TagW; o + TagW <= TagRowW; o++) begin
      low = o - int'(DirEntryW - TagW);
      if (backdoor_tag[o+:TagW] == tag && backdoor_tag[o-StateW+:StateW] != '0 &&
          low / DirCodeW == (o + TagW - 1) / DirCodeW) begin
        hits++;
        place.tag_lsb = o;
        place.way = low / DirCodeW;
      end
    end
    ok = hits == 1;
    if (!ok)
      tb_error($sformatf(
               "backdoor: line 0x%010h found %0d times in the tag row of slice %0d set %0d",
               line << 6,
               hits,
               place.slice,
               place.set
               ));
  endtask

  // the data array entry that holds the given value, searched in both banks
  task automatic find_data(longint unsigned line, bit [LineW-1:0] value, ref array_place_t place,
                           output bit ok);
    int total;
    total = 0;
    backdoor_line = value;
    for (int b = 0; b < DataBanks; b++) begin
      access(BackdoorDataFind, place.slice, b, 0);
      if (backdoor_matches != 0) begin
        place.bank   = b;
        place.index  = backdoor_index;
        place.offset = backdoor_offset;
      end
      total += backdoor_matches;
    end
    ok = total == 1;
    if (!ok)
      tb_error($sformatf(
               "backdoor: data of line 0x%010h found in %0d data array entries of slice %0d",
               line << 6,
               total,
               place.slice
               ));
  endtask

  task automatic locate(longint unsigned line, bit [LineW-1:0] value, output array_place_t place,
                        output bit ok);
    bit tag_ok;
    bit data_ok;
    find_way(line, place, tag_ok);
    data_ok = 0;
    if (tag_ok) find_data(line, value, place, data_ok);
    ok = tag_ok && data_ok;
    if (ok)
      tb_note($sformatf(
              "backdoor: line 0x%010h in slice %0d set %0d way %0d, tag at row bit %0d, data bank %0d entry %0d",
              line << 6,
              place.slice,
              place.set,
              place.way,
              place.tag_lsb,
              place.bank,
              place.index
              ));
  endtask

  // ==========================================================================
  // Bit flips
  // ==========================================================================

  // bits are counted from data bit 0 of the word, a second bit of -1 is none
  task automatic flip_data(array_place_t place, int word, int first, int second = -1);
    backdoor_data = '0;
    backdoor_data[place.offset[word]+first] = 1'b1;
    if (second >= 0) backdoor_data[place.offset[word]+second] = 1'b1;
    access(BackdoorDataFlip, place.slice, place.bank, place.index);
  endtask

  // bits are counted from tag bit 0 of the way's entry
  task automatic flip_tag(array_place_t place, int first, int second = -1);
    backdoor_tag = '0;
    backdoor_tag[place.tag_lsb+first] = 1'b1;
    if (second >= 0) backdoor_tag[place.tag_lsb+second] = 1'b1;
    access(BackdoorTagFlip, place.slice, 0, place.set);
  endtask

  task automatic read_data(array_place_t place, output bit [LineCodeW-1:0] entry);
    access(BackdoorDataRead, place.slice, place.bank, place.index);
    entry = backdoor_data;
  endtask
endclass
