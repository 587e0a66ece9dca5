// Map comparison and the map invariants
package olv_scoreboard_pkg;
  import olv_model_pkg::model_rec_t;
  import olv_model_pkg::model_fact_t;

  localparam int PloamBurstWords = 12;

  // Time span of one burst, preamble included
  typedef struct {
    int onu;
    int begin_word;
    int end_word;
  } burst_span_t;

  function automatic string record_text(model_rec_t record);
    return $sformatf(
        "alloc %0d start %0d grant %0d dbru %0d ploam %0d profile %0d",
        record.alloc_id,
        record.start,
        record.grant,
        record.dbru,
        record.ploam,
        record.profile
    );
  endfunction

  function automatic bit same_record(model_rec_t first, model_rec_t second);
    return first.alloc_id == second.alloc_id && first.start == second.start &&
        first.grant == second.grant && first.dbru == second.dbru &&
        first.ploam == second.ploam && first.profile == second.profile;
  endfunction

  // The caller raises the error; we print what went wrong
  function automatic void report(string label, string message);
    $display("scoreboard, %s: %s", label, message);
  endfunction

  // Expected against seen records. Prints the first difference only.
  function automatic bit compare(model_rec_t expected[$], model_rec_t seen[$],
                                 string label = "map");
    int common = (expected.size() < seen.size()) ? expected.size() : seen.size();
    for (int index = 0; index < common; index++) begin
      if (!same_record(expected[index], seen[index])) begin
        report(label, $sformatf(
               "first difference at record %0d (%0d expected, %0d seen)\n  expected %s\n  seen     %s",
               index,
               expected.size(),
               seen.size(),
               record_text(
                   expected[index]
               ),
               record_text(
                   seen[index]
               )
               ));
        return 0;
      end
    end
    if (expected.size() > common) begin
      report(label, $sformatf(
             "%0d records expected, %0d seen; first missing: %s",
             expected.size(),
             seen.size(),
             record_text(
                 expected[common]
             )
             ));
      return 0;
    end
    if (seen.size() > common) begin
      report(label, $sformatf(
             "%0d records expected, %0d seen; first extra: %s",
             expected.size(),
             seen.size(),
             record_text(
                 seen[common]
             )
             ));
      return 0;
    end
    return 1;
  endfunction

  // The invariants with the per-T-CONT demand and maximum given. The ONU,
  // source and guaranteed words of each T-CONT come from the facts of the
  // model's latest pass.
  function automatic bit check_invariants(model_rec_t seen[$], int frame_words, int quiet_prefix,
                                          int overhead[], int demand[int], int maximum[int],
                                          int min_grant, bit shortfall, string label = "map");
    model_fact_t facts[int] = olv_model_pkg::latest_facts;
    foreach (facts[alloc_id]) begin
      if (demand.exists(alloc_id)) facts[alloc_id].demand = demand[alloc_id];
      if (maximum.exists(alloc_id)) facts[alloc_id].max_words = maximum[alloc_id];
    end
    return check_map(
        seen,
        frame_words,
        quiet_prefix,
        overhead,
        facts,
        min_grant,
        shortfall,
        olv_model_pkg::latest_facts_exact,
        label
    );
  endfunction

  // The five invariants and the minimum grant on each record. The facts hold every
  // eligible T-CONT of the map. When they are not exact (a pass was cut short
  // in the last three frames) the demand, the guaranteed words and so the
  // surplus are unknown, and only the maximum bounds the data words.
  function automatic bit check_map(model_rec_t seen[$], int frame_words, int quiet_prefix,
                                   int overhead[], model_fact_t facts[int], int min_grant,
                                   bit shortfall, bit facts_exact, string label = "map");
    bit ok = 1;
    int burst_onu[$];
    int burst_first[$];
    bit onu_seen[int];
    int data_of[int];
    burst_span_t spans[$];
    int used = quiet_prefix;

    // Every record is for an eligible T-CONT, with the DBRu of its source
    foreach (seen[index]) begin
      model_rec_t record = seen[index];
      if (!facts.exists(record.alloc_id)) begin
        report(label, $sformatf(
               "record %0d is for a T-CONT that is not eligible: %s", index, record_text(record)));
        return 0;
      end
      if (record.profile < 0 || record.profile >= overhead.size()) begin
        report(label, $sformatf(
               "record %0d names an unknown profile: %s", index, record_text(record)));
        return 0;
      end
      if (record.dbru != facts[record.alloc_id].report) begin
        report(label, $sformatf("record %0d has the wrong DBRu flag: %s", index, record_text(record)
               ));
        ok = 0;
      end
    end

    // Bursts: runs of records of one ONU
    foreach (seen[index]) begin
      int onu = facts[seen[index].alloc_id].onu;
      if (index == 0 || onu != burst_onu[burst_onu.size()-1]) begin
        if (onu_seen.exists(onu)) begin
          report(label, $sformatf("invariant 3: ONU %0d has records in two bursts", onu));
          ok = 0;
        end
        onu_seen[onu] = 1;
        burst_onu.push_back(onu);
        burst_first.push_back(index);
      end else begin
        if (seen[index].ploam) begin
          report(label, $sformatf(
                 "record %0d carries PLOAMu inside a burst: %s", index, record_text(seen[index])));
          ok = 0;
        end
        if (seen[index].profile != seen[index-1].profile) begin
          report(label, $sformatf(
                 "record %0d changes profile inside a burst: %s", index, record_text(seen[index])));
          ok = 0;
        end
      end
    end

    // Invariant 1: room
    foreach (burst_first[burst]) begin
      model_rec_t first = seen[burst_first[burst]];
      used += overhead[first.profile] + (first.ploam ? PloamBurstWords : 0);
    end
    foreach (seen[index]) used += seen[index].grant;
    if (used > frame_words) begin
      report(
          label, $sformatf(
          "invariant 1: quiet prefix, preambles and grants take %0d words of %0d", used, frame_words
          ));
      ok = 0;
    end

    // Invariants 2 and 3: each burst is one run of words after its preamble
    foreach (burst_first[burst]) begin
      model_rec_t first = seen[burst_first[burst]];
      int last = (burst == burst_first.size() - 1) ? seen.size() - 1 : burst_first[burst+1] - 1;
      int ordered[$];
      burst_span_t span;
      for (int index = burst_first[burst]; index <= last; index++) ordered.push_back(index);
      ordered.sort() with (seen[item].start);
      for (int position = 1; position < ordered.size(); position++) begin
        model_rec_t previous = seen[ordered[position-1]];
        model_rec_t record = seen[ordered[position]];
        if (record.start < previous.start + previous.grant) begin
          report(
              label, $sformatf(
              "invariant 2: records overlap\n  %s\n  %s", record_text(previous), record_text(record)
              ));
          ok = 0;
        end else if (record.start != previous.start + previous.grant) begin
          report(label, $sformatf(
                 "invariant 3: gap inside the burst of ONU %0d\n  %s\n  %s",
                 burst_onu[burst],
                 record_text(
                     previous
                 ),
                 record_text(
                     record
                 )
                 ));
          ok = 0;
        end
      end
      span.onu = burst_onu[burst];
      span.begin_word = seen[ordered[0]].start - overhead[first.profile] -
          (first.ploam ? PloamBurstWords : 0);
      span.end_word = seen[ordered[ordered.size()-1]].start + seen[ordered[ordered.size()-1]].grant;
      spans.push_back(span);
    end

    // Invariant 2: no burst overlaps the quiet prefix or another burst
    spans.sort() with (item.begin_word);
    foreach (spans[index]) begin
      if (index == 0 && spans[index].begin_word < quiet_prefix) begin
        report(label, $sformatf(
               "invariant 2: burst of ONU %0d with its preamble starts at word %0d, before the quiet prefix %0d ends",
               spans[index].onu,
               spans[index].begin_word,
               quiet_prefix
               ));
        ok = 0;
      end
      if (index > 0 && spans[index].begin_word < spans[index-1].end_word) begin
        report(label, $sformatf(
               "invariant 2: preamble of ONU %0d at word %0d overlaps the burst of ONU %0d ending at %0d",
               spans[index].onu,
               spans[index].begin_word,
               spans[index-1].onu,
               spans[index-1].end_word
               ));
        ok = 0;
      end
      if (spans[index].end_word > frame_words) begin
        report(label, $sformatf(
               "burst of ONU %0d ends at word %0d, past the frame",
               spans[index].onu,
               spans[index].end_word
               ));
        ok = 0;
      end
    end

    // Data words of each T-CONT
    foreach (seen[index]) begin
      int alloc_id = seen[index].alloc_id;
      if (data_of.exists(alloc_id)) begin
        report(label, $sformatf("T-CONT %0d has more than one record", alloc_id));
        ok = 0;
      end else data_of[alloc_id] = 0;
      data_of[alloc_id] += seen[index].grant - (seen[index].dbru ? 1 : 0);
    end

    foreach (data_of[alloc_id]) begin
      model_fact_t fact = facts[alloc_id];
      int data = data_of[alloc_id];
      int surplus = data - fact.guaranteed;
      int limit = (fact.demand < fact.max_words) ? fact.demand : fact.max_words;

      // Invariant 4: demand and maximum
      if (!facts_exact) limit = fact.max_words;
      if (data > limit) begin
        report(label, $sformatf(
               "invariant 4: T-CONT %0d has %0d data words, demand %0d, maximum %0d",
               alloc_id,
               data,
               fact.demand,
               fact.max_words
               ));
        ok = 0;
      end
      if (!facts_exact) continue;

      // Invariant 5: no surplus after a shortfall
      if (shortfall && surplus > 0) begin
        report(label, $sformatf(
               "invariant 5: T-CONT %0d has %0d surplus words in a map with a shortfall",
               alloc_id,
               surplus
               ));
        ok = 0;
      end

      // Minimum grant, on the T-CONT's record in the map
      if (surplus > 0 && data < min_grant && data != fact.demand && data != fact.max_words) begin
        report(label, $sformatf(
               "T-CONT %0d has %0d data words with %0d of surplus, below the minimum grant %0d",
               alloc_id,
               data,
               surplus,
               min_grant
               ));
        ok = 0;
      end
    end

    return ok;
  endfunction

endpackage
