module tb_ram_case #(
    parameter int Depth  = 64,
    parameter int Width  = 41,
    parameter int Cycles = 4000
) (
    input  logic clk_i,
    output int   passed_o,
    output int   failed_o,
    output logic done_o
);

  localparam int AddrW = $clog2(Depth);
  localparam int MacroW = (Depth == 256 && Width <= 32) ? 32 : (Depth == 256 && Width <= 48) ? 48 : 64;
  localparam int Tiles = (Width + MacroW - 1) / MacroW;
  localparam int LastTileW = Width - (Tiles - 1) * MacroW;

  logic             req;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] wmask;
  logic [Width-1:0] rdata;

  // reference content and which bits of it have been written
  logic [Width-1:0] expected[Depth];
  logic [Width-1:0] known   [Depth];

  int               errors;

  sey_ram_1p #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .wmask_i(wmask),
      .rdata_o(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] value = '0;
    for (int low = 0; low < Width; low += 32) begin
      value = (value << 32) | Width'($urandom());
    end
    return value;
  endfunction

  task automatic note(string what);
    if (errors == 0) begin
      passed_o++;
      $display("PASS %0dx%0d %s", Depth, Width, what);
    end else begin
      failed_o++;
      $display("FAIL %0dx%0d %s: %0d mismatches", Depth, Width, what, errors);
    end
  endtask

  task automatic access (logic write, logic [AddrW-1:0] where, logic [Width-1:0] value,
                         logic [Width-1:0] mask);
    @(negedge clk_i);
    req   = 1'b1;
    we    = write;
    addr  = where;
    wdata = value;
    wmask = mask;
    @(posedge clk_i);
    #1;
    req = 1'b0;
    if (write) begin
      expected[where] = (expected[where] & ~mask) | (value & mask);
      known[where] |= mask;
    end
  endtask

  task automatic check_read(string what, logic [AddrW-1:0] where);
    access (1'b0, where, '0, '0);
    if (((rdata ^ expected[where]) & known[where]) != '0) begin
      errors++;
      if (errors <= 5) begin
        $display("  %s: address %0d read %h, expected %h under %h", what, where, rdata,
                 expected[where], known[where]);
      end
    end
  endtask

  // the flip goes through the tile's own macro model
  task automatic flip(int tile, int where, int bit_index);
    if (tile == 0) begin
      u_dut.gen_tile[0].gen_macro.u_macro.flip_bit(where, bit_index);
    end else begin
      u_dut.gen_tile[Tiles-1].gen_macro.u_macro.flip_bit(where, bit_index);
    end
  endtask

  initial begin
    logic [Width-1:0] last_read;
    logic             pending_read;
    logic [AddrW-1:0] read_addr;

    passed_o = 0;
    failed_o = 0;
    done_o   = 1'b0;
    req      = 1'b0;
    we       = 1'b0;
    addr     = '0;
    wdata    = '0;
    wmask    = '0;
    for (int where = 0; where < Depth; where++) known[where] = '0;

    // power-up content
    errors = 0;
    begin
      logic [Width-1:0] first;
      access (1'b0, AddrW'(Depth - 1), '0, '0);
      first = rdata;
      access (1'b0, AddrW'(Depth - 2), '0, '0);
      if (first == '0 && rdata == '0) errors++;
    end
    note("power-up content is not cleared");

    // full writes, then read back
    errors = 0;
    for (int where = 0; where < Depth; where++) begin
      access (1'b1, AddrW'(where), random_word(), '1);
    end
    for (int where = 0; where < Depth; where++) begin
      check_read("full word", AddrW'(where));
    end
    note("full-word write and read back");

    // random traffic with masks, idle cycles and held output
    errors = 0;
    pending_read = 1'b0;
    last_read = rdata;
    read_addr = '0;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      req  = $urandom_range(9) < 8;
      we   = 1'($urandom_range(1));
      addr = AddrW'($urandom_range(Depth - 1));
      if ($urandom_range(3) == 0) addr = AddrW'($urandom_range(3));
      wdata = random_word();
      case ($urandom_range(
          3
      ))
        0: wmask = '1;
        1: wmask = '0;
        default: wmask = random_word();
      endcase
      @(posedge clk_i);
      #1;
      if (req && we) begin
        expected[addr] = (expected[addr] & ~wmask) | (wdata & wmask);
        known[addr] |= wmask;
      end
      if (req && !we) begin
        if (((rdata ^ expected[addr]) & known[addr]) != '0) begin
          errors++;
          if (errors <= 5) begin
            $display("  random read: address %0d read %h, expected %h under %h", addr, rdata,
                     expected[addr], known[addr]);
          end
        end
        last_read = rdata;
      end else if (rdata !== last_read) begin
        errors++;
        if (errors <= 5) $display("  read data changed without a read");
      end
    end
    req = 1'b0;
    note($sformatf("%0d cycles of masked writes, reads and idle", Cycles));

    // upsets in the first and the last tile
    errors = 0;
    for (int trial = 0; trial < 64; trial++) begin
      int tile;
      int where;
      int bit_index;
      int position;
      tile = (trial % 2 == 0) ? 0 : Tiles - 1;
      where = int'($urandom_range(Depth - 1));
      bit_index = int'($urandom_range((tile == Tiles - 1) ? LastTileW - 1 : MacroW - 1));
      position = tile * MacroW + bit_index;
      access (1'b1, AddrW'(where), random_word(), '1);
      flip(tile, where, bit_index);
      expected[where][position] = ~expected[where][position];
      check_read("upset", AddrW'(where));
    end
    note("flip_bit in the first and last tile shows in the read word");

    // upsets in the pad of the last tile never reach the port
    errors = 0;
    if (LastTileW < MacroW) begin
      for (int trial = 0; trial < 16; trial++) begin
        int where;
        where = int'($urandom_range(Depth - 1));
        access (1'b1, AddrW'(where), random_word(), '1);
        flip(Tiles - 1, where, int'($urandom_range(MacroW - 1, LastTileW)));
        check_read("pad upset", AddrW'(where));
      end
    end
    note("flip_bit in the pad bits is not visible");

    done_o = 1'b1;
  end

endmodule
