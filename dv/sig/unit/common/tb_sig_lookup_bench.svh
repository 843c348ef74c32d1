// ============================================================================
// tb_sig_lookup_bench.svh
// Bench state and table port of a lookup unit harness
// ============================================================================

  // The including harness declares rst_ni, table_req, table_done, expected_q,
  // Latency, DoneWait and Label before the include, and the tasks cycle,
  // idle_inputs, traffic, capture_read and access_after_reset.

  // --------------------------------------------------------------------------
  // Bench state
  // --------------------------------------------------------------------------
  int unsigned errors;
  int unsigned checks;
  int unsigned lookups;
  int unsigned done_seen;
  int unsigned max_reported;

  assign errors_o = errors;
  assign checks_o = checks;

  function automatic int unsigned capacity(int unsigned cls);
    case (cls)
      0:       return Class0Capacity;
      1:       return Class1Capacity;
      default: return Class2Capacity;
    endcase
  endfunction

  task automatic error(input string text);
    errors++;
    if (max_reported < 20) begin
      max_reported++;
      $display("ERROR %s: %s (%0t)", Label, text, $time);
    end
  endtask

  // Done pulses, counted at every edge
  always @(posedge clk_i) begin
    if (rst_ni && table_done === 1'b1) begin
      done_seen++;
    end
  end

  // --------------------------------------------------------------------------
  // Reset and idle cycles
  // --------------------------------------------------------------------------
  task automatic start_bench();
    done_o       = 1'b0;
    errors       = 0;
    checks       = 0;
    lookups      = 0;
    done_seen    = 0;
    max_reported = 0;
    rst_ni       = 1'b0;
    idle_inputs();
  endtask

  task automatic idle(input int unsigned cycles);
    idle_inputs();
    repeat (cycles) cycle();
  endtask

  task automatic leave_first_reset();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (Latency - 1) expected_q.push_back('0);
    idle(2);
  endtask

  // The pipeline empties in reset, so the expectations restart from idle.
  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk_i);
    rst_ni = 1'b0;
    idle_inputs();
    expected_q.delete();
    repeat (cycles) cycle();
    @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (Latency - 1) expected_q.push_back('0);
  endtask

  // Resets at random points of random traffic. A table access comes in the
  // first cycle after each reset, then lookups on the tables that it kept.
  task automatic reset_rounds();
    for (int unsigned round = 0; round < 4; round++) begin
      fork
        traffic(300, 60);
        begin
          repeat ($urandom_range(250, 20)) @(negedge clk_i);
          #1 rst_ni = 1'b0;
          expected_q.delete();
        end
      join_any
      disable fork;
      idle_inputs();
      apply_reset($urandom_range(3, 1));
      access_after_reset(round % 2 == 0);
      traffic(100, 50);
    end
  endtask

  // --------------------------------------------------------------------------
  // Table port
  // --------------------------------------------------------------------------
  // One request and its done pulse. The harness samples its read data in
  // capture_read at the fall after the pulse.
  task automatic table_access(input macl_sig_table_req_t request, input string target);
    int unsigned done_before;
    int unsigned waited;
    idle_inputs();
    table_req   = request;
    done_before = done_seen;
    cycle();
    idle_inputs();
    waited = 0;
    while (done_seen == done_before && waited < DoneWait) begin
      cycle();
      waited++;
      if (done_seen != done_before) capture_read();
    end
    checks++;
    if (done_seen == done_before) error($sformatf("no table done for %s", target));
    // One pulse only
    repeat ($urandom_range(2)) cycle();
    checks++;
    if (done_seen != done_before + 1) begin
      error($sformatf("%0d done pulses for one request", done_seen - done_before));
    end
  endtask

  // Requests for the other table must raise no done. The index is drawn from
  // 0 to indices - 1.
  task automatic other_table_request(input macl_sig_table_e table_sel, input int unsigned indices);
    int unsigned done_before = done_seen;
    string       table_name = (table_sel == SIG_TABLE_PILOT) ? "pilot" : "entry";
    idle_inputs();
    table_req.valid     = 1'b1;
    table_req.write     = $urandom_range(1);
    table_req.table_sel = table_sel;
    table_req.cls       = CLASS_W'($urandom_range(NUM_CLASSES - 1));
    table_req.index     = (indices > 1) ? INDEX_W'($urandom_range(indices - 1)) : '0;
    table_req.pilot     = $urandom;
    cycle();
    idle(DoneWait);
    checks++;
    if (done_seen != done_before)
      error($sformatf("done for a request to the %s table", table_name));
  endtask
