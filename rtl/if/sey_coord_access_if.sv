interface sey_coord_access_if;
  import sey_pkg::*;

  // indirect access to one entry, written as its code word
  logic                  req;
  logic                  we;
  logic [  LinkIdxW-1:0] table_index;
  logic [CoordAddrW-1:0] entry;
  logic [CoordWordW-1:0] wdata;
  logic                  ack;
  logic [    AngleW-1:0] rdata;
  logic                  rdata_error;

  // first uncorrectable entry found by the scrubber, held until cleared
  logic                  status_clear;
  logic                  status_latched;
  logic [  LinkIdxW-1:0] status_table;
  logic [CoordAddrW-1:0] status_entry;

  modport ctrl(
      output req,
      output we,
      output table_index,
      output entry,
      output wdata,
      input ack,
      input rdata,
      input rdata_error,
      output status_clear,
      input status_latched,
      input status_table,
      input status_entry
  );
  modport unit(
      input req,
      input we,
      input table_index,
      input entry,
      input wdata,
      output ack,
      output rdata,
      output rdata_error,
      input status_clear,
      output status_latched,
      output status_table,
      output status_entry
  );
endinterface
