package sey_sram_model_pkg;

  // one macro model instance as the testbench sees it; the lint of the design alone reads none
  // of its fields
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  virtual class sram_handle;
    string path;
    int words;
    int bits;

    function new(string instance_path, int instance_words, int instance_bits);
      path  = instance_path;
      words = instance_words;
      bits  = instance_bits;
    endfunction

    pure virtual task flip(int address, int index);
    pure virtual function logic [63:0] peek(int address);
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  sram_handle instances[$];

  function automatic void register(sram_handle handle);
    instances.push_back(handle);
  endfunction

endpackage
