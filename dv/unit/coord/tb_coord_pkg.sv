package tb_coord_pkg;

  localparam int MaxTaps = 32;

  // ports of each table macro as sampled at its last rising edge
  string paths[$];
  logic enable[MaxTaps];
  logic write[MaxTaps];
  logic read[MaxTaps];
  logic [7:0] address[MaxTaps];
  logic [31:0] wdata[MaxTaps];
  logic [31:0] wmask[MaxTaps];

  function automatic int register(string path);
    if (paths.size() >= MaxTaps) $fatal(1, "more than %0d table macros", MaxTaps);
    paths.push_back(path);
    return paths.size() - 1;
  endfunction

endpackage
