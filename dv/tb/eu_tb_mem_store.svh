// Shared by eu_tb_axi_mem and eu_tb_mem_port, which include it after declaring word_addr_t,
// PlusargPrefix and SeedBase.

typedef struct packed {
  addr_t      low;
  addr_t      high;
  logic [1:0] resp;
} err_range_t;

// STORAGE AND SETTINGS
data_t mem[word_addr_t];
err_range_t err_ranges[$];

int unsigned lat_min;
int unsigned lat_max;
int unsigned ready_pct;
int unsigned valid_pct;
logic [31:0] rng;

// RANDOM NUMBERS
function automatic logic [31:0] next_random();
  rng ^= rng << 13;
  rng ^= rng >> 17;
  rng ^= rng << 5;
  return rng;
endfunction

function automatic bit chance(input int unsigned percent);
  return (next_random() % 100) < percent;
endfunction

function automatic int unsigned pick_latency();
  if (lat_max <= lat_min) return lat_min;
  return lat_min + (next_random() % (lat_max - lat_min + 1));
endfunction

// SETTINGS FROM PLUSARGS
initial begin
  int unsigned seed;
  int unsigned value;
  addr_t err_low;
  addr_t err_high;

  lat_min   = MinLatency;
  lat_max   = MaxLatency;
  ready_pct = ReadyPercent;
  valid_pct = ValidPercent;
  seed      = 1;
  void'($value$plusargs("seed=%d", seed));
  if ($value$plusargs({PlusargPrefix, "lat_min=%d"}, value)) lat_min = value;
  if ($value$plusargs({PlusargPrefix, "lat_max=%d"}, value)) lat_max = value;
  if ($value$plusargs({PlusargPrefix, "ready_pct=%d"}, value)) ready_pct = value;
  if ($value$plusargs({PlusargPrefix, "valid_pct=%d"}, value)) valid_pct = value;
  rng = SeedBase ^ (seed * 32'h85eb_ca6b) ^ (SeedSalt * 32'hc2b2_ae35);
  if (rng == 0) rng = 32'h1;
  if ($value$plusargs(
          {PlusargPrefix, "err_low=%h"}, err_low
      ) && $value$plusargs(
          {PlusargPrefix, "err_high=%h"}, err_high
      )) begin
    value = 2;
    void'($value$plusargs({PlusargPrefix, "err_resp=%d"}, value));
    add_error_range(err_low, err_high, value[1:0]);
  end
end

// BACKDOOR ACCESS
/* verilator lint_off UNUSEDSIGNAL */
function automatic data_t read_word(input addr_t addr);
  word_addr_t word = addr[AddrWidth-1:4];
  return mem.exists(word) ? mem[word] : '0;
endfunction
/* verilator lint_on UNUSEDSIGNAL */

task automatic write_word(input addr_t addr, input data_t data, input strb_t strb = '1);
  word_addr_t word = addr[AddrWidth-1:4];
  data_t      merged = read_word(addr);
  for (int i = 0; i < StrbWidth; i++) begin
    if (strb[i]) merged[8*i+:8] = data[8*i+:8];
  end
  mem[word] = merged;
endtask

function automatic logic [7:0] read_byte(input addr_t addr);
  data_t word = read_word(addr);
  return word[8*addr[3:0]+:8];
endfunction

task automatic write_byte(input addr_t addr, input logic [7:0] value);
  write_word(addr, data_t'(value) << (8 * addr[3:0]), strb_t'(1) << addr[3:0]);
endtask

task automatic write_bytes(input addr_t addr, input byte unsigned data[]);
  foreach (data[i]) write_byte(addr + addr_t'(i), data[i]);
endtask

task automatic read_bytes(input addr_t addr, input int unsigned count, output byte unsigned data[]);
  data = new[count];
  foreach (data[i]) data[i] = read_byte(addr + addr_t'(i));
endtask

task automatic add_error_range(input addr_t low, input addr_t high, input logic [1:0] resp);
  err_range_t range;
  range.low  = low;
  range.high = high;
  range.resp = resp;
  err_ranges.push_back(range);
endtask

task automatic clear_error_ranges();
  err_ranges.delete();
endtask

task automatic set_timing(input int unsigned min_latency, input int unsigned max_latency,
                          input int unsigned ready_percent, input int unsigned valid_percent);
  lat_min   = min_latency;
  lat_max   = max_latency;
  ready_pct = ready_percent;
  valid_pct = valid_percent;
endtask

// A burst that touches an error range takes that range's response on its B or every R beat.
function automatic logic [1:0] burst_resp(input addr_t addr, input int unsigned len);
  addr_t last = addr + ((addr_t'(len) + 1) << 4) - 1;
  foreach (err_ranges[i]) begin
    if (addr <= err_ranges[i].high && last >= err_ranges[i].low) return err_ranges[i].resp;
  end
  return AxiRespOkay;
endfunction

