package tb_seu_pkg;

  // voted registers of the design, by the number register returned, reached through the checker
  // bound into each; requests are served one at a time by the addressed checker
  string paths[$];
  int widths[$];
  int upsets[$];
  int target = -1;
  int copy_mask = 0;
  int index = 0;
  int requested = 0;
  int served = 0;
  bit busy = 0;
  longint edge_ps = 0;
  event request;

  function automatic int register(string path, int width);
    paths.push_back(path);
    widths.push_back(width);
    upsets.push_back(0);
    return paths.size() - 1;
  endfunction

  // inverts the copies in mask of one bit for one cycle of the register's own clock; returns the
  // rising edge after which the upset was deposited
  task automatic upset(input int id, input int mask, input int bit_index, output longint at_ps);
    wait (!busy);
    busy = 1;
    target = id;
    copy_mask = mask;
    index = bit_index;
    requested++;
    ->request;
    wait (served == requested);
    at_ps = edge_ps;
    upsets[id]++;
    busy = 0;
  endtask

  // expectations of the reference model, after the two ECC counts of each of the six memories
  localparam int ExpCycles = 12;
  localparam int ExpDescriptor = ExpCycles + 1;
  localparam int RelaxedFragments = 0;
  localparam int RelaxedEvtJumps = 1;
  localparam int RelaxedDescriptor = 2;
  localparam int RelaxedLost = 3;
  localparam int OutputUpsets = 0;
  localparam int OutputRepaired = 1;
  localparam int OutputCrcFailed = 2;

  import "DPI-C" function int unsigned sm_ecc_syndrome(
    input longint unsigned word,
    input int data_bits
  );
  import "DPI-C" function void sm_seu_clear();
  import "DPI-C" function void sm_seu_expect_ecc(
    input int memory,
    input int corrected,
    input int uncorrectable
  );
  import "DPI-C" function void sm_seu_expect_cycles(input int cycles);
  import "DPI-C" function longint sm_seu_expected(input int which);
  import "DPI-C" function int sm_seu_delay_word(
    input int link,
    input int unsigned stub,
    input int errors,
    input longint w_now,
    input longint w_last
  );
  import "DPI-C" function int sm_seu_delay_open(input longint w_now);
  import "DPI-C" function int sm_seu_latency_word(
    input longint w,
    input int link,
    input int errors,
    input longint w_now
  );
  import "DPI-C" function int sm_seu_ring_word(
    input longint w,
    input int link,
    input int errors
  );
  import "DPI-C" function int sm_seu_descriptor(
    input longint accept_crossing,
    input int errors_first,
    input int errors_second
  );
  import "DPI-C" function void sm_seu_output_upset(
    input int port,
    input longint number,
    input int unsigned original,
    input int unsigned mask
  );
  import "DPI-C" function longint sm_seu_output_stat(input int which);
  import "DPI-C" function int unsigned sm_seu_register_reset(input int addr);
  import "DPI-C" function void sm_seu_set_relaxed(input int on);
  import "DPI-C" function longint sm_seu_relaxed_stat(input int which);

endpackage
