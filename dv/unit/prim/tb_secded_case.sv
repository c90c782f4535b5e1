module tb_secded_case #(
    parameter int DataW         = 34,
    parameter int CheckW        = 7,
    parameter int Words         = 200,
    parameter int PairWords     = 8,
    parameter int RandomDoubles = 100000
) (
    output int   passed_o,
    output int   failed_o,
    output logic done_o
);

  localparam int CodeW = DataW + CheckW;

  logic [DataW-1:0] data;
  logic [CodeW-1:0] code;
  logic [CodeW-1:0] received;
  logic [DataW-1:0] corrected;
  logic             single;
  logic             double;

  sey_secded_enc #(
      .DataW (DataW),
      .CheckW(CheckW)
  ) u_enc (
      .data_i(data),
      .code_o(code)
  );

  sey_secded_dec #(
      .DataW (DataW),
      .CheckW(CheckW)
  ) u_dec (
      .code_i  (received),
      .data_o  (corrected),
      .single_o(single),
      .double_o(double)
  );

  // reference columns, enumerated here independently of the package
  logic [CheckW-1:0] column[DataW];

  function automatic int weight_of(int value);
    int count = 0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      count += (value >> bit_index) & 1;
    end
    return count;
  endfunction

  function automatic logic [CheckW-1:0] reference_check(logic [DataW-1:0] value);
    logic [CheckW-1:0] check = '0;
    for (int index = 0; index < DataW; index++) begin
      if (value[index]) check ^= column[index];
    end
    return check;
  endfunction

  function automatic logic [DataW-1:0] random_data();
    logic [DataW-1:0] value = '0;
    for (int low = 0; low < DataW; low += 32) begin
      value = (value << 32) | DataW'($urandom());
    end
    return value;
  endfunction

  int errors;

  task automatic note(string what, int bad);
    if (bad == 0) begin
      passed_o++;
      $display("PASS %0d/%0d %s", DataW, CheckW, what);
    end else begin
      failed_o++;
      $display("FAIL %0d/%0d %s: %0d mismatches", DataW, CheckW, what, bad);
    end
  endtask

  task automatic complain(string what, logic [DataW-1:0] value, int first, int second);
    errors++;
    if (errors <= 5) begin
      $display("  %s: data %h flips %0d %0d -> data %h single %b double %b", what, value, first,
               second, corrected, single, double);
    end
  endtask

  initial begin
    int found;
    passed_o = 0;
    failed_o = 0;
    done_o = 1'b0;

    // weight 3 first, then 5, then 7, each in ascending value order
    found = 0;
    for (int weight = 3; weight <= CheckW && found < DataW; weight += 2) begin
      for (int value = 1; value < (1 << CheckW) && found < DataW; value++) begin
        if (weight_of(value) == weight) begin
          column[found] = CheckW'(value);
          found++;
        end
      end
    end
    if (found != DataW) $fatal(1, "not enough odd-weight columns");

    // encoder against the reference matrix
    errors = 0;
    for (int word = 0; word < Words; word++) begin
      data = random_data();
      #1;
      if (code !== {reference_check(data), data}) begin
        errors++;
        if (errors <= 5) $display("  data %h code %h", data, code);
      end
    end
    note("encoder matches reference matrix", errors);

    // clean words
    errors = 0;
    for (int word = 0; word < Words; word++) begin
      data = random_data();
      #1;
      received = code;
      #1;
      if (corrected !== data || single || double) complain("clean", data, -1, -1);
    end
    note("clean words decode unchanged", errors);

    // every single-bit error
    errors = 0;
    for (int word = 0; word < Words; word++) begin
      data = random_data();
      #1;
      for (int position = 0; position < CodeW; position++) begin
        received = code;
        received[position] = ~received[position];
        #1;
        if (corrected !== data || !single || double) complain("single", data, position, -1);
      end
    end
    note($sformatf("all %0d single-bit errors corrected over %0d words", CodeW, Words), errors);

    // every double-bit error on a few words
    errors = 0;
    for (int word = 0; word < PairWords; word++) begin
      data = random_data();
      #1;
      for (int first = 0; first < CodeW; first++) begin
        for (int second = first + 1; second < CodeW; second++) begin
          received = code;
          received[first] = ~received[first];
          received[second] = ~received[second];
          #1;
          if (single || !double) complain("double", data, first, second);
        end
      end
    end
    note($sformatf(
         "all %0d double-bit errors detected over %0d words", CodeW * (CodeW - 1) / 2, PairWords),
         errors);

    // random double-bit errors
    errors = 0;
    for (int trial = 0; trial < RandomDoubles; trial++) begin
      int first;
      int second;
      data  = random_data();
      first = int'($urandom_range(CodeW - 1));
      do second = int'($urandom_range(CodeW - 1)); while (second == first);
      #1;
      received = code;
      received[first] = ~received[first];
      received[second] = ~received[second];
      #1;
      if (single || !double) complain("double", data, first, second);
    end
    note($sformatf("%0d random double-bit errors detected", RandomDoubles), errors);

    done_o = 1'b1;
  end

endmodule
