package tb_seu_pkg;

  // one voted register of the design, reached through the checker bound into it
  virtual class tmr_handle;
    string path;
    int width;
    int upsets;
    longint last_edge_ps;

    function new(string instance_path, int instance_width);
      path   = instance_path;
      width  = instance_width;
      upsets = 0;
    endfunction

    // inverts the copies in copy_mask of one bit for one cycle of the register's own clock
    pure virtual task upset(int copy_mask, int index);
  endclass

  tmr_handle registers[$];

  function automatic void register(tmr_handle handle);
    registers.push_back(handle);
  endfunction

  // expectations of the reference model, after the two ECC counts of each of the six memories
  localparam int ExpCycles = 12;
  localparam int ExpDescriptor = ExpCycles + 1;
  localparam int RelaxedFragments = 0;
  localparam int RelaxedEvtJumps = 1;
  localparam int RelaxedDescriptor = 2;
  localparam int RelaxedLost = 3;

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
  import "DPI-C" function void sm_seu_set_relaxed(input int on);
  import "DPI-C" function longint sm_seu_relaxed_stat(input int which);

endpackage
