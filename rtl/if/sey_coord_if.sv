interface sey_coord_if;
  import sey_pkg::*;

  // aligner side: the positions of the words that the row register loads at the end of the
  // cycle in which load is high, after pattern injection
  logic                                   load;
  logic [NumLinks-1:0][StubPositionW-1:0] position;

  // table side: the decoded entries of the row on display and the enable taken with that row,
  // valid in the cycle in which the row strobe is high
  logic [NumLinks-1:0][       AngleW-1:0] angle;
  logic [NumLinks-1:0]                    convert;

  modport aligner(output load, output position);
  modport lut(input load, input position, output angle, output convert);
  modport selector(input angle, input convert);
endinterface
