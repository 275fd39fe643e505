  // included by the trie root and stage testbenches, whose state and tasks it drives; each gives
  // reset_read_slot()

  // low six bits near the top and a run of ones above them, so the carry ripples far or wraps
  function automatic logic [ResultPtrWidth-1:0] carry_base(input int unsigned width);
    /* verilator no_inline_task */
    logic [ResultPtrWidth-1:0] upper;
    int unsigned run;
    run   = $urandom_range(width - 6, 1);
    upper = (ResultPtrWidth'($urandom()) << run) | ((ResultPtrWidth'(1) << run) - 1'b1);
    upper = upper & ((ResultPtrWidth'(1) << (width - 6)) - 1'b1);
    return {upper[ResultPtrWidth-7:0], 6'($urandom_range(63, 34))};
  endfunction

  task automatic drive_slots();
    forever begin
      slot_t slot;
      bit send;
      bit lookup;
      @(negedge clk_i);
      cycle++;
      check_outputs();
      while (flip_q.size() != 0) apply_flip(flip_q.pop_front());
      slot = random_slot();
      slot.kind = SlotIdle;
      send = 1'b1;
      lookup = 1'b0;
      if (reset_request && !in_reset) begin
        start_reset();
        send = 1'b0;
      end else if (in_reset) begin
        if (reset_left == 0) begin
          rst_n = 1'b1;
          in_reset = 1'b0;
          wdata = '0;
          // the first cycle out of reset carries an access
          if (!filled || $urandom_range(1) == 0) begin
            lookup = 1'b1;
          end else begin
            slot = reset_read_slot();
          end
        end else begin
          reset_left--;
          slot_in.kind = SlotIdle;
          send = 1'b0;
        end
      end else begin
        push_data();
        if (program_q.size() != 0 && item_ready(
                program_q[0]
            ) && $urandom_range(
                99
            ) < maint_pct) begin
          slot = program_q.pop_front().slot;
        end else if (lookup_q.size() != 0) begin
          slot = lookup_q.pop_front();
        end else if ($urandom_range(99) < lookup_pct) begin
          lookup = 1'b1;
        end
      end
      if (lookup) begin
        slot = random_lookup();
        // no word is known before the fill
        if (!filled) slot.next.fmt = FmtNone;
      end
      if (send) drive(slot);
    end
  endtask
