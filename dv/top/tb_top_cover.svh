// Functional coverage sampled by the testbench

// Head mode, table size and build at every lock
covergroup mode_cover with function sample (int head, int entries, int antennas);
  head: coverpoint head {bins fh420 = {420}; bins fh945 = {945};}
  entries: coverpoint entries {
    bins one = {1};
    bins few = {[2 : 16]};
    bins many = {[17 : 255]};
    bins full = {256};
  }
  build: coverpoint antennas {bins one_antenna = {1}; bins two_antennas = {2};}
  head_entries_build: cross head, entries, build;
endgroup

// Every interrupt cause, one sample per set bit of each IRQ_STATUS read
covergroup irq_cover with function sample (int cause);
  cause: coverpoint cause {
    bins lock_gained = {0};
    bins lock_lost = {1};
    bins frame_done = {2};
    bins frame_drop = {3};
    bins fifo_flush = {4};
    bins fifo_overflow = {5};
    bins deadline_miss = {6};
    bins span_warn = {7};
    bins long_echo = {8};
    bins boundary_move = {9};
    bins commit_done = {10};
    bins config_error = {11};
    bins snap_done = {12};
    bins move_lost = {13};
    bins false_lock = {14};
    bins report_lost = {15};
  }
endgroup

// PSLVERR by cause, classed from the register description below
typedef enum int {
  BUS_UNMAPPED_READ,
  BUS_UNMAPPED_WRITE,
  BUS_READ_ONLY_WRITE,
  BUS_FROZEN_WRITE,
  BUS_COMMIT_BUSY,
  BUS_FIELD_BOUND
} bus_error_e;

covergroup bus_error_cover with function sample (int cause);
  cause: coverpoint cause {
    bins unmapped_read = {BUS_UNMAPPED_READ};
    bins unmapped_write = {BUS_UNMAPPED_WRITE};
    bins read_only_write = {BUS_READ_ONLY_WRITE};
    bins frozen_write = {BUS_FROZEN_WRITE};
    bins commit_while_busy = {BUS_COMMIT_BUSY};
    bins past_field_bound = {BUS_FIELD_BOUND};
  }
endgroup

// A commit request taken in each acquisition state
covergroup commit_cover with function sample (int state);
  state: coverpoint state {
    bins settle = {HFS_ACQ_SETTLE};
    bins coarse1 = {HFS_ACQ_COARSE1};
    bins coarse2 = {HFS_ACQ_COARSE2};
    bins search = {HFS_ACQ_SEARCH};
    bins ident = {HFS_ACQ_IDENT};
    bins confirm = {HFS_ACQ_CONFIRM};
    bins locked = {HFS_ACQ_LOCKED};
  }
endgroup

mode_cover modes = new;
irq_cover interrupts = new;
bus_error_cover bus_errors = new;
commit_cover commit_states = new;

// Access of every register word, from the register description. A refused transfer is
// classed by the rules of the interface document: a read is refused only off the map, and a
// write off the map, to a word without a writable field, with a field past its bound, or to
// a frozen word while a commit is busy.
localparam int MAP_WRITABLE = 1;
localparam int MAP_FROZEN = 2;
int    register_map [int];
int    limit_offset [$];
int    limit_mask   [$];
int    limit_lsb    [$];
int    limit_max    [$];
string limit_name   [$];

task automatic cover_load_map();
  string path;
  string line;
  int    file;
  int    offset;
  int    value;
  int    writable;
  int    frozen;
  string name;
  if (!$value$plusargs("resets=%s", path)) path = "reset_values.txt";
  file = $fopen(path, "r");
  if (file == 0) return;
  void'($fgets(line, file));
  while ($fscanf(file, " %d %d %d %d %s", offset, value, writable, frozen, name) == 5)
    register_map[offset] = (writable != 0 ? MAP_WRITABLE : 0) | (frozen != 0 ? MAP_FROZEN : 0);
  $fclose(file);

  if (!$value$plusargs("limits=%s", path)) path = "field_limits.txt";
  file = $fopen(path, "r");
  top_tb_pkg::score::check(file != 0, {"no field limits in ", path});
  if (file == 0) return;
  void'($fgets(line, file));
  while ($fscanf(file, " %d %d %d %d %s", offset, value, writable, frozen, name) == 5) begin
    limit_offset.push_back(offset);
    limit_mask.push_back(value);
    limit_lsb.push_back(writable);
    limit_max.push_back(frozen);
    limit_name.push_back(name);
  end
  $fclose(file);
endtask

// A written word that sets a bounded field past its bound
function automatic logic past_bound(input logic [15:0] addr, input logic [31:0] data);
  foreach (limit_offset[n])
    if (limit_offset[n] == int'(addr) &&
        int'((data >> limit_lsb[n]) & 32'(limit_mask[n])) > limit_max[n])
      return 1'b1;
  return 1'b0;
endfunction

// The largest value a write may give a field: its bound, or all ones without one
function automatic int field_largest(input logic [15:0] addr, input int lsb, input int mask);
  foreach (limit_offset[n])
    if (limit_offset[n] == int'(addr) && limit_lsb[n] == lsb) return limit_max[n];
  return mask;
endfunction

function automatic int bus_error_cause(input logic write, input logic [15:0] addr,
                                      input logic [31:0] data);
  int access;
  if (!register_map.exists(int'(addr))) return write ? BUS_UNMAPPED_WRITE : BUS_UNMAPPED_READ;
  access = register_map[int'(addr)];
  if (!write) return -1;
  if ((access & MAP_WRITABLE) == 0) return BUS_READ_ONLY_WRITE;
  if (past_bound(addr, data)) return BUS_FIELD_BOUND;
  if ((access & MAP_FROZEN) == 0) return -1;
  return addr == HFS_COMMIT_OFFSET ? BUS_COMMIT_BUSY : BUS_FROZEN_WRITE;
endfunction

// Coverage of one finished bus transfer
task automatic cover_transfer(input logic write, input logic [15:0] addr, input logic [31:0] data,
                              input logic error);
  int cause;
  if (write && !error)
    top_tb_pkg::score::check(!past_bound(addr, data), $sformatf(
                             "write of 0x%08h to 0x%04h past a field bound was taken", data, addr));
  if (error) begin
    cause = bus_error_cause(write, addr, data);
    top_tb_pkg::score::check(register_map.size() > 0, $sformatf(
                             "PSLVERR at 0x%04h with no register map to class it", addr));
    top_tb_pkg::score::check(cause >= 0, $sformatf(
                             "%s of 0x%04h answered PSLVERR, which no rule allows",
                             write ? "write" : "read",
                             addr
                             ));
    if (cause >= 0) bus_errors.sample(cause);
  end
  if (write && !error && addr == HFS_COMMIT_OFFSET && data[0])
    commit_states.sample(top_tb_pkg::acq_state_now);
  if (!write && !error && addr == HFS_IRQ_STATUS_OFFSET)
    for (int cause = 0; cause < 16; cause++) if (data[cause]) interrupts.sample(cause);
endtask
