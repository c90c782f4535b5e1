interface sey_ebuf_if;
  import sey_pkg::*;

  // descriptors in accept order
  logic                 desc_valid;
  logic                 desc_ready;
  desc_t                desc;
  logic                 desc_error;
  logic                 desc_run;  // entry kind from the voted flops, valid even when desc_error

  // zero-suppressed words of the current window: per row one crossing word, then its stub words
  logic                 item_valid;
  logic                 item_ready;
  logic                 item_is_xing;
  logic                 item_last;
  logic  [ StreamW-1:0] item_data;
  logic                 item_errored;
  logic  [LinkIdxW-1:0] item_link;
  logic                 item_ring_error;  // crossing word: a word of the row failed to decode

  modport buffer(
      output desc_valid,
      input desc_ready,
      output desc,
      output desc_error,
      output desc_run,
      output item_valid,
      input item_ready,
      output item_is_xing,
      output item_last,
      output item_data,
      output item_errored,
      output item_link,
      output item_ring_error
  );

  modport builder(
      input desc_valid,
      output desc_ready,
      input desc,
      input desc_error,
      input desc_run,
      input item_valid,
      output item_ready,
      input item_is_xing,
      input item_last,
      input item_data,
      input item_errored,
      input item_link,
      input item_ring_error
  );
endinterface
