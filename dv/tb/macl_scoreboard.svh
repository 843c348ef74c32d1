// ============================================================================
// macl_scoreboard.svh
// Result scoreboard against the command timeline
// ============================================================================

  class macl_scoreboard;
    macl_timeline  tl;
    macl_pending_t pending           [$];
    int            lower_k;
    int            errors;
    int            checked;
    int            hits;
    int            max_report             = 10;
    longint        latency_min;
    longint        latency_max;
    longint        latency_hist[int];
    int            strict_checked;
    int            strict_failed;
    int            directed_checked;
    bit            require_prefix;

    function new(macl_timeline tl);
      this.tl = tl;
      clear_stats();
    endfunction

    function void clear_stats();
      latency_min = 64'h7FFFFFFFFFFFFFFF;
      latency_max = 0;
      latency_hist.delete();
      strict_checked = 0;
      strict_failed  = 0;
    endfunction

    function void error(string msg);
      errors++;
      if (errors <= max_report) $display("[%0t] SCOREBOARD ERROR: %s", $time, msg);
    endfunction

    function int outstanding();
      return pending.size();
    endfunction

    function void key_accepted(macl_key_item_t item, longint unsigned at_edge);
      pending.push_back('{item: item, at_edge: at_edge});
    endfunction

    // Keys in flight are dropped by a reset, and so is the model history
    function void on_reset();
      pending.delete();
      tl.reset();
      lower_k = 0;
    endfunction

    function string key_text(macl_key_item_t item);
      macl_key_t k;

      k = item.data;
      return $sformatf(
          "tag %0d %s src %h dst %h sport %0d dport %0d proto %0d",
          item.tag,
          item.ktype == MODE_IPV6 ? "v6" : "v4",
          k.src,
          k.dst,
          k.sport,
          k.dport,
          k.proto
      );
    endfunction

    function void result(macl_result_t got, longint unsigned at_edge, longint last_ready_low);
      macl_pending_t       p;
      macl_prefix_search_t search;
      longint              latency;
      int                  lo;
      int                  hi;

      if (pending.size() == 0) begin
        error($sformatf(
              "result with no key in flight: tag %0d hit %0d index %0d", got.tag, got.hit, got.index
              ));
        return;
      end
      p = pending.pop_front();
      checked++;
      if (got.hit) hits++;

      // hit, index, action against the admissible prefixes
      lo     = (tl.min_seen(p.at_edge) > lower_k) ? tl.min_seen(p.at_edge) : lower_k;
      hi     = tl.max_seen(p.at_edge);
      search = search_prefixes(tl, p.item, got, lo, hi);
      if (!search.echo_ok) error(echo_error(checked, got, p.item));
      if (search.missing >= 0) error($sformatf("prefix %0d no longer held", search.missing));
      if (search.found < 0) begin
        error($sformatf(
              "%s accepted edge %0d: got hit %0d index %0d action %h, expected hit %0d index %0d action %h (prefixes %0d..%0d)",
              key_text(
                  p.item
              ),
              p.at_edge,
              got.hit,
              got.index,
              got.action,
              search.exp_hit,
              search.exp_index,
              search.exp_action,
              lo,
              hi
              ));
      end else begin
        lower_k = search.found;
      end

      // directed expectation, independent of the model
      if (p.item.check_exp) begin
        directed_checked++;
        if (got.hit !== p.item.exp_hit || (p.item.exp_hit && got.index !== RULE_IDX_W'(p.item.exp_index))) begin
          error($sformatf(
                "%s: got hit %0d index %0d, test expects hit %0d index %0d",
                key_text(
                    p.item
                ),
                got.hit,
                got.index,
                p.item.exp_hit,
                p.item.exp_index
                ));
        end
      end

      // latency
      latency = longint'(at_edge) - longint'(p.at_edge);
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      if (latency_hist.exists(int'(latency))) latency_hist[int'(latency)]++;
      else latency_hist[int'(latency)] = 1;
      if (last_ready_low < longint'(p.at_edge)) begin
        strict_checked++;
        if (latency != LATENCY) begin
          strict_failed++;
          error($sformatf(
                "tag %0d accepted on edge %0d, res_ready high throughout: latency %0d, expected %0d",
                p.item.tag,
                p.at_edge,
                latency,
                LATENCY
                ));
        end
      end else if (latency < LATENCY) begin
        error($sformatf("tag %0d: latency %0d below %0d", p.item.tag, latency, LATENCY));
      end

    endfunction

    // Drops states that no key in flight or still to come can see
    function void tick(longint unsigned at_edge);
      int floor_k;

      floor_k = (pending.size() > 0) ? tl.min_seen(pending[0].at_edge) : tl.min_seen(at_edge);
      if (floor_k < lower_k) floor_k = lower_k;
      tl.prune(floor_k);
    endfunction

    function void report(string name);
      string hist;

      hist = "";
      foreach (latency_hist[l]) hist = {hist, $sformatf(" %0d:%0d", l, latency_hist[l])};
      $display(
          "[%s] results %0d (hits %0d, directed %0d), errors %0d, latency min %0d max %0d, res_ready-high keys %0d with latency 16: %0d, histogram%s",
          name, checked, hits, directed_checked, errors, (checked > 0) ? latency_min : 0,
          latency_max, strict_checked, strict_checked - strict_failed, hist);
    endfunction
  endclass
