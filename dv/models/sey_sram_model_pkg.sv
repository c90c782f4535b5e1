package sey_sram_model_pkg;

  localparam int OpDump = 0;
  localparam int OpFlip = 1;

  // registered macro model instances, by the number register returned
  string paths[$];
  int words[$];
  int bits[$];

  // One request at a time, served by the process of the addressed instance. A class handle could
  // not be used for this, because Verilator binds a class declared in a module to one instance of
  // each parameter set.
  // the counts start at zero and are then advanced by the requester and the instances
  /* verilator lint_off PROCASSINIT */
  int target = -1;
  int operation = OpDump;
  int address = 0;
  int index = 0;
  int requested = 0;
  int served = 0;
  bit busy = 0;
  /* verilator lint_on PROCASSINIT */
  event request;
  logic [63:0] image[];

  function automatic int register(string path, int word_count, int bit_count);
    paths.push_back(path);
    words.push_back(word_count);
    bits.push_back(bit_count);
    return paths.size() - 1;
  endfunction

  task automatic call(input int id, input int op, input int word_address, input int bit_index);
    wait (!busy);
    busy = 1;
    target = id;
    operation = op;
    address = word_address;
    index = bit_index;
    requested++;
    ->request;
    wait (served == requested);
    busy = 0;
  endtask

  // every word of one instance
  task automatic dump(input int id, output logic [63:0] contents[]);
    call(id, OpDump, 0, 0);
    contents = image;
  endtask

  task automatic flip(input int id, input int word_address, input int bit_index);
    call(id, OpFlip, word_address, bit_index);
  endtask

endpackage
