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

// PSLVERR by cause. The cause is told from the address range of the map: configuration and
// staging writes are refused only while a commit is busy, the other words below 0x2000 are taken
// as read only, and a refused read can only be an unmapped one. A write into a hole of a range
// therefore counts as that range's cause.
typedef enum int {
  BUS_UNMAPPED_READ,
  BUS_UNMAPPED_WRITE,
  BUS_READ_ONLY_WRITE,
  BUS_FROZEN_WRITE,
  BUS_COMMIT_BUSY
} bus_error_e;

covergroup bus_error_cover with function sample (int cause);
  cause: coverpoint cause {
    bins unmapped_read = {BUS_UNMAPPED_READ};
    bins unmapped_write = {BUS_UNMAPPED_WRITE};
    bins read_only_write = {BUS_READ_ONLY_WRITE};
    bins frozen_write = {BUS_FROZEN_WRITE};
    bins commit_while_busy = {BUS_COMMIT_BUSY};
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

function automatic int bus_error_cause(input logic write, input logic [15:0] addr);
  if (!write) return BUS_UNMAPPED_READ;
  if (addr == HFS_COMMIT_OFFSET) return BUS_COMMIT_BUSY;
  if ((addr >= 16'h0100 && addr < 16'h0800) || (addr >= 16'h1000 && addr < 16'h1800))
    return BUS_FROZEN_WRITE;
  if (addr < 16'h2000) return BUS_READ_ONLY_WRITE;
  return BUS_UNMAPPED_WRITE;
endfunction

// Coverage of one finished bus transfer
task automatic cover_transfer(input logic write, input logic [15:0] addr, input logic [31:0] data,
                              input logic error);
  if (error) bus_errors.sample(bus_error_cause(write, addr));
  if (write && !error && addr == HFS_COMMIT_OFFSET && data[0])
    commit_states.sample(top_tb_pkg::acq_state_now);
  if (!write && !error && addr == HFS_IRQ_STATUS_OFFSET)
    for (int cause = 0; cause < 16; cause++) if (data[cause]) interrupts.sample(cause);
endtask
