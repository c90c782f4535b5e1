package tb_matcher_pkg;
  import sey_pkg::*;

  // largest count a run descriptor holds
  localparam int RunFull = (1 << RunCountW) - 1;

  // one descriptor as the builder must receive it
  typedef struct {
    bit is_run;
    bit restart;
    int restarts;
    int evt;
    int count;
    int bx;
    int rows;
    int first;
    int error_summary;
    int link_mask;
    int stub_count;
    bit stale;
    int trunc_limit;
    bit both_copies_bad;
  } expect_desc_t;

  typedef struct {
    bit is_xing;
    bit last;
    int data;
    bit errored;
    int link;
    bit ring_error;
  } expect_item_t;

  typedef struct {
    int accept;
    int rows;
    int evt;
    int restarts;
    int bx;
    bit restart;
    int error_summary;
    int link_mask;
    int stub_count;
    bit stale;
    int trunc_limit;
  } window_t;

  typedef struct {
    int first;
    int rows;
    int evt;
    int restarts;
    bit restart;
    int count;
    int due;
  } run_t;

  // Transaction-level model of the matcher and event buffer, written from the readout rules of
  // the specification. A credit or run entry returned through the return port in a cycle of
  // crossing c is free for the accept and the run decision of crossing c.
  class readout_model;
    int credits;
    int runs;
    int credits_used;
    int runs_used;
    bit restart_pending;
    window_t open_windows[$];
    bit run_active;
    run_t run;
    run_t ended[$];
    expect_desc_t expected[$];
    aligned_row_t rows[int];
    bit stale_rows[int];
    int written_in[int];
    int model_errors;
    string error_text[$];

    // coverage of the corner cases
    int cover_run_end_credit;
    int cover_run_end_reset;
    int cover_run_end_full;
    int unsent;
    int cover_run_continues;
    int cover_run_waits;
    int cover_credit_return_at_close;
    int cover_lost;
    int cover_full;

    function new(int credits_total, int runs_total);
      credits = credits_total;
      runs = runs_total;
      reset();
    endfunction

    function void reset();
      credits_used = 0;
      runs_used = 0;
      restart_pending = 1;
      open_windows.delete();
      run_active = 0;
      ended.delete();
      expected.delete();
      written_in.delete();
    endfunction

    function void fail(string text);
      model_errors++;
      error_text.push_back(text);
    endfunction

    function int in_use();
      return credits_used + runs_used;
    endfunction

    // nothing open or pending in crossing c, counting an accept in c
    function bit quiet(bit accept);
      return open_windows.size() == 0 && !run_active && ended.size() == 0 && !accept;
    endfunction

    function void write_desc(int crossing, expect_desc_t desc);
      if (written_in.exists(crossing)) begin
        fail($sformatf("two descriptors written in crossing %0d", crossing));
      end
      written_in[crossing] = 1;
      expected.push_back(desc);
    endfunction

    function void write_run(int crossing, run_t done);
      expect_desc_t desc;
      desc = '{default: 0};
      desc.is_run = 1;
      desc.restart = done.restart;
      desc.restarts = done.restarts;
      desc.evt = done.evt;
      desc.count = done.count;
      desc.first = done.first;
      desc.rows = done.rows;
      runs_used++;
      write_desc(crossing, desc);
    endfunction

    // one crossing: rows and closes, then the coded command, then the accept
    function void step(int crossing, bit accept, bit reset_command, int evt, int restarts, int bx,
                       int window_rows, int trunc_limit, bit credit_returned);
      aligned_row_t row;
      bit stale;
      int keep[$];
      int runs_free;
      bit credit_free;
      bit end_run;
      bit restart;

      row   = rows[crossing];
      stale = stale_rows[crossing];

      // rows of open windows
      foreach (open_windows[index]) begin
        int first;
        first = open_windows[index].accept + MatchOffsetK;
        if (crossing >= first && crossing < first + open_windows[index].rows) begin
          for (int link = 0; link < NumLinks; link++) begin
            if (row[link].status == StatusErrored) begin
              open_windows[index].error_summary |= 1 << link;
            end
            if (row[link].status == StatusMasked) begin
              open_windows[index].link_mask |= 1 << link;
            end
            if (row[link].status == StatusValid || row[link].status == StatusErrored) begin
              open_windows[index].stub_count++;
            end
          end
          open_windows[index].stale |= stale;
        end
      end

      // closes
      while (open_windows.size() > 0 &&
             open_windows[0].accept + MatchOffsetK + open_windows[0].rows - 1 == crossing) begin
        expect_desc_t desc;
        window_t done;
        done = open_windows.pop_front();
        desc = '{default: 0};
        desc.restart = done.restart;
        desc.restarts = done.restarts;
        desc.evt = done.evt;
        desc.bx = done.bx;
        desc.rows = done.rows;
        desc.first = done.accept + MatchOffsetK;
        desc.error_summary = done.error_summary;
        desc.link_mask = done.link_mask;
        desc.stub_count = done.stub_count;
        desc.stale = done.stale;
        desc.trunc_limit = done.trunc_limit;
        write_desc(crossing, desc);
        if (credit_returned && run_active) cover_credit_return_at_close++;
      end
      foreach (open_windows[index]) begin
        if (open_windows[index].accept + MatchOffsetK + open_windows[index].rows - 1 < crossing) begin
          fail($sformatf("window of crossing %0d missed its close", open_windows[index].accept));
        end
      end

      // ended runs that reached their first event's close
      if (ended.size() > 0 && ended[0].due == crossing) begin
        run_t done;
        done = ended.pop_front();
        write_run(crossing, done);
      end

      // run end: a reset, or a free credit while two run entries are free
      runs_free = runs - runs_used - ended.size();
      credit_free = credits_used < credits;
      end_run = 0;
      if (run_active && reset_command) begin
        if (runs_free >= 1) begin
          end_run = 1;
          cover_run_end_reset++;
        end else begin
          cover_run_continues++;
        end
      end else if (run_active && credit_free && runs_free >= 2) begin
        end_run = 1;
        cover_run_end_credit++;
      end
      if (!end_run && run_active && run.count == RunFull && runs_free >= 1) begin
        end_run = 1;
        cover_run_end_full++;
      end
      if (end_run) begin
        int close;
        close = run.first + MatchOffsetK + run.rows - 1;
        run_active = 0;
        run.due = close > crossing ? close : crossing;
        if (run.due == crossing) begin
          write_run(crossing, run);
        end else begin
          cover_run_waits++;
          ended.push_back(run);
        end
      end

      // accept
      restart = restart_pending || reset_command;
      if (accept) begin
        restart_pending = 0;
        if (!credit_free) cover_full++;
        if (run_active) begin
          if (run.count < RunFull) run.count++;
          else unsent++;
          restart_pending = restart;
          cover_lost++;
        end else if (credit_free) begin
          window_t opened;
          opened = '{default: 0};
          opened.accept = crossing;
          opened.rows = window_rows;
          opened.evt = evt;
          opened.restarts = restarts;
          opened.bx = bx;
          opened.restart = restart;
          opened.trunc_limit = trunc_limit;
          open_windows.push_back(opened);
          credits_used++;
        end else begin
          run = '{default: 0};
          run.first = crossing;
          run.rows = window_rows;
          run.evt = evt;
          run.restarts = restarts;
          run.restart = restart;
          run.count = 1;
          run_active = 1;
          cover_lost++;
        end
      end else begin
        restart_pending = restart;
      end
    endfunction

    // zero-suppressed items of a window, with words hit by an uncorrectable ring error errored
    function void window_items(expect_desc_t desc, int double_links[int],
                               ref expect_item_t items[$]);
      items.delete();
      for (int offset = 0; offset < desc.rows; offset++) begin
        aligned_row_t row;
        int crossing;
        int valid_bits;
        int error_bits;
        int hit;
        expect_item_t item;
        crossing = desc.first + offset;
        row = rows[crossing];
        hit = double_links.exists(crossing) ? double_links[crossing] : 0;
        valid_bits = 0;
        error_bits = 0;
        for (int link = 0; link < NumLinks; link++) begin
          if (hit[link]) begin
            error_bits |= 1 << link;
          end else if (row[link].status == StatusValid) begin
            valid_bits |= 1 << link;
          end else if (row[link].status == StatusErrored) begin
            error_bits |= 1 << link;
          end
        end
        item = '{default: 0};
        item.is_xing = 1;
        item.data = (valid_bits << 16) | error_bits;
        item.ring_error = hit != 0;
        items.push_back(item);
        for (int link = 0; link < NumLinks; link++) begin
          if (valid_bits[link] || error_bits[link]) begin
            item = '{default: 0};
            item.data = row[link].stub;
            item.errored = error_bits[link];
            item.link = link;
            items.push_back(item);
          end
        end
      end
      items[items.size()-1].last = 1;
    endfunction

  endclass

endpackage
