interface sey_frag_if;
  import sey_pkg::*;

  // fragment words from the builder; kind is constant over a fragment and acts with its last word
  logic               valid;
  logic               ready;
  logic [StreamW-1:0] data;
  logic               last;
  return_e            kind;

  modport builder(
      output valid,
      input ready,
      output data,
      output last,
      output kind
  );

  modport share(
      input valid,
      output ready,
      input data,
      input last,
      input kind
  );
endinterface
