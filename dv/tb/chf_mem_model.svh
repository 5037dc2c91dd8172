// ============================================================================
// chf_mem_model.svh : sparse memory, error ranges and write log
// ============================================================================

class chf_range;
  bit     [31:0] low;
  bit     [31:0] high;
  bit     [ 1:0] resp;
  int            latency;
  longint        from_cycle;

  function new(bit [31:0] low = 0, bit [31:0] high = 0);
    this.low        = low;
    this.high       = high;
    this.resp       = chf_pkg::AXI_SLVERR;
    this.latency    = 0;
    this.from_cycle = 0;
  endfunction

  // Overlap with [address, address + bytes)
  function bit overlaps(bit [31:0] address, int unsigned bytes);
    longint first;
    longint last;
    first = longint'(address);
    last  = first + longint'(bytes);
    return first < longint'(high) && last > longint'(low);
  endfunction
endclass

// One write as seen on AW, W and B
class chf_write_rec;
  int unsigned         number;
  bit          [ 31:0] aw_addr;
  bit          [  4:0] aw_id;
  bit          [  7:0] aw_len;
  bit          [  2:0] aw_size;
  bit          [  1:0] aw_burst;
  longint              aw_first;
  longint              aw_cycle;
  bit          [255:0] data;
  bit          [ 31:0] strb;
  bit                  last;
  longint              w_first;
  longint              w_cycle;
  bit          [  1:0] resp;
  longint              b_cycle;

  // First cycle in which either half of the write was presented
  function longint first_valid();
    return (aw_first < w_first) ? aw_first : w_first;
  endfunction

  function int low_lane();
    for (int i = 0; i < 32; i++) if (strb[i]) return i;
    return -1;
  endfunction

  function int lane_count();
    int count;
    count = 0;
    for (int i = 0; i < 32; i++) if (strb[i]) count++;
    return count;
  endfunction

  function bit [31:0] byte_addr();
    int lane;
    lane = low_lane();
    return {aw_addr[31:5], 5'd0} + 32'(lane < 0 ? 0 : lane);
  endfunction

  function bit [63:0] data64();
    int lane;
    lane = low_lane();
    if (lane < 0) lane = 0;
    return 64'(data >> (8 * (lane & 24)));
  endfunction

  function bit [31:0] data32();
    int lane;
    lane = low_lane();
    if (lane < 0) lane = 0;
    return 32'(data >> (8 * (lane & 28)));
  endfunction
endclass

class chf_mem_model;
  bit           [255:0] beats[bit        [26:0]];
  chf_range             read_errors [$];
  chf_range             write_errors[$];
  chf_range             slow_ranges [$];
  chf_range             forbidden   [$];
  chf_range             read_holds  [$];
  chf_write_rec         writes      [$];
  bit                   keep_log                  = 1;

  function void clear_faults();
    read_errors.delete();
    write_errors.delete();
    slow_ranges.delete();
    forbidden.delete();
    read_holds.delete();
  endfunction

  // ==========================================================================
  // Backdoor access
  // ==========================================================================

  function bit [255:0] read_beat(bit [31:0] address);
    bit [26:0] index;
    index = address[31:5];
    if (beats.exists(index)) return beats[index];
    return '0;
  endfunction

  function void write_beat(bit [31:0] address, bit [255:0] data, bit [31:0] strb = '1);
    bit [255:0] value;
    value = read_beat(address);
    for (int i = 0; i < 32; i++) if (strb[i]) value[8*i+:8] = data[8*i+:8];
    beats[address[31:5]] = value;
  endfunction

  function bit [7:0] read8(bit [31:0] address);
    bit [255:0] value;
    value = read_beat(address);
    return value[8*address[4:0]+:8];
  endfunction

  function bit [15:0] read16(bit [31:0] address);
    return {read8(address + 1), read8(address)};
  endfunction

  function bit [31:0] read32(bit [31:0] address);
    return {read16(address + 2), read16(address)};
  endfunction

  function void write8(bit [31:0] address, bit [7:0] value);
    bit [255:0] data;
    data = '0;
    data[8*address[4:0]+:8] = value;
    write_beat(address, data, 32'h1 << address[4:0]);
  endfunction

  function void write16(bit [31:0] address, bit [15:0] value);
    write8(address, value[7:0]);
    write8(address + 1, value[15:8]);
  endfunction

  function void write32(bit [31:0] address, bit [31:0] value);
    write16(address, value[15:0]);
    write16(address + 2, value[31:16]);
  endfunction

  function void fill_zero(bit [31:0] address, int unsigned bytes);
    for (int unsigned offset = 0; offset < bytes; offset += 32)
    beats[27'((address+offset)>>5)] = '0;
  endfunction

  // ==========================================================================
  // Faults
  // ==========================================================================

  function chf_range add_read_error(bit [31:0] low, bit [31:0] high,
                                    bit [1:0] resp = chf_pkg::AXI_SLVERR);
    chf_range range;
    range      = new(low, high);
    range.resp = resp;
    read_errors.push_back(range);
    return range;
  endfunction

  function void drop_read_error(chf_range range);
    foreach (read_errors[i]) begin
      if (read_errors[i] == range) begin
        read_errors.delete(i);
        return;
      end
    end
  endfunction

  function chf_range add_write_error(bit [31:0] low, bit [31:0] high,
                                     bit [1:0] resp = chf_pkg::AXI_SLVERR);
    chf_range range;
    range      = new(low, high);
    range.resp = resp;
    write_errors.push_back(range);
    return range;
  endfunction

  function chf_range add_slow(bit [31:0] low, bit [31:0] high, int latency);
    chf_range range;
    range         = new(low, high);
    range.latency = latency;
    slow_ranges.push_back(range);
    return range;
  endfunction

  function chf_range add_forbidden(bit [31:0] low, bit [31:0] high, longint from_cycle);
    chf_range range;
    range            = new(low, high);
    range.from_cycle = from_cycle;
    forbidden.push_back(range);
    return range;
  endfunction

  // Reads accepted while a hold covers them wait until the test releases them
  function chf_range add_read_hold(bit [31:0] low, bit [31:0] high);
    chf_range range;
    range = new(low, high);
    read_holds.push_back(range);
    return range;
  endfunction

  // Reads already held stay held
  function void drop_read_hold(chf_range range);
    foreach (read_holds[i]) begin
      if (read_holds[i] == range) begin
        read_holds.delete(i);
        return;
      end
    end
  endfunction

  function bit read_held(bit [31:0] address, int unsigned bytes);
    foreach (read_holds[i]) if (read_holds[i].overlaps(address, bytes)) return 1;
    return 0;
  endfunction

  function bit [1:0] read_resp(bit [31:0] address, int unsigned bytes = 32);
    foreach (read_errors[i])
    if (read_errors[i].overlaps(address, bytes)) return read_errors[i].resp;
    return chf_pkg::AXI_OKAY;
  endfunction

  function bit read_fails(bit [31:0] address, int unsigned bytes = 32);
    return read_resp(address, bytes) inside {chf_pkg::AXI_SLVERR, chf_pkg::AXI_DECERR};
  endfunction

  function bit [1:0] write_resp(bit [31:0] address, bit [31:0] strb);
    foreach (write_errors[i])
    for (int lane = 0; lane < 32; lane++)
    if (strb[lane] && write_errors[i].overlaps({address[31:5], 5'd0} + 32'(lane), 1))
      return write_errors[i].resp;
    return chf_pkg::AXI_OKAY;
  endfunction

  // Latency of a read, or -1 for the agent's own setting
  function int slow_latency(bit [31:0] address, int unsigned bytes);
    foreach (slow_ranges[i])
    if (slow_ranges[i].overlaps(address, bytes)) return slow_ranges[i].latency;
    return -1;
  endfunction

  function void check_forbidden(bit [31:0] address, int unsigned bytes, longint cycle);
    foreach (forbidden[i])
    if (cycle >= forbidden[i].from_cycle && forbidden[i].overlaps(address, bytes))
      tb_error($sformatf("read of %08h (%0d bytes) after its epoch retired", address, bytes));
  endfunction
endclass
