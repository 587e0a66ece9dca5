// Directed scenarios for the reference model, expected values worked out by hand
module tb;
  import olv_regs_pkg::*;
  import olv_model_pkg::*;
  import olv_scoreboard_pkg::*;

  localparam int FullTconts = 1024;
  localparam int FullOnus = 256;
  localparam int FullFrame = 38880;
  localparam int SmallTconts = 64;
  localparam int SmallOnus = 16;
  localparam int SmallFrame = 4000;

  model_rec_t no_records[$];
  int checks;
  int failures;

  function automatic model_rec_t record(int alloc_id, int start, int grant, bit dbru, bit ploam,
                                        int profile);
    model_rec_t result;
    result.alloc_id = alloc_id;
    result.start = start;
    result.grant = grant;
    result.dbru = dbru;
    result.ploam = ploam;
    result.profile = profile;
    return result;
  endfunction

  function automatic void fail(string message);
    failures++;
    $error("%s", message);
  endfunction

  function automatic void expect_value(string label, int seen, int expected);
    checks++;
    if (seen != expected) fail($sformatf("%s: expected %0d, seen %0d", label, expected, seen));
  endfunction

  // Both maps of the latest pass, then the invariants on the normal one
  function automatic void expect_maps(olv_model model, string label, model_rec_t normal[$],
                                      model_rec_t fallback[$]);
    model_fact_t facts[int];
    int overhead[];
    checks += 3;
    if (!compare(normal, model.normal_map, {label, " normal"})) fail({label, " normal map"});
    if (!compare(fallback, model.fallback_map, {label, " fallback"}))
      fail({label, " fallback map"});
    model.map_facts(facts);
    model.overheads(overhead);
    if (!check_map(
            model.normal_map,
            model.frame_words,
            model.quiet_prefix(),
            overhead,
            facts,
            model.live_min_grant(),
            model.shortfall(),
            1,
            label
        ))
      fail({label, " invariants"});
  endfunction

  function automatic void push(olv_model model, int frame, int op, int unsigned arg0 = 0,
                               int unsigned arg1 = 0, int unsigned arg2 = 0, int unsigned arg3 = 0);
    int unsigned arg[4];
    arg[0] = arg0;
    arg[1] = arg1;
    arg[2] = arg2;
    arg[3] = arg3;
    model.cmd_push(frame, op, arg);
  endfunction

  function automatic void tcont_set(olv_model model, int frame, int alloc_id, int onu, int source,
                                    bit hint_enable, int fixed_rate, int assured_rate,
                                    int max_words, int weight);
    push(model, frame, OpTcontSet, alloc_id | (onu << 16) | (source << 24) | (hint_enable << 26),
         fixed_rate, assured_rate, max_words | (weight << 16));
  endfunction

  function automatic void onu_set(olv_model model, int frame, int onu, int profile, bit active);
    push(model, frame, OpOnuSet, onu | (profile << 8) | (active << 16));
  endfunction

  function automatic void expect_result(olv_model model, string label, int result, int executed);
    int last_result;
    int count;
    model.cmd_results(last_result, count);
    expect_value({label, " result"}, last_result, result);
    expect_value({label, " executed"}, count, executed);
  endfunction

  // Words per frame with 8 fraction bits
  function automatic int rate(int words);
    return words * 256;
  endfunction

  // One report-sourced T-CONT, fixed 40 and assured 120, on a profile with
  // overhead 30, full-size configuration
  task automatic report_tcont();
    olv_model model = new(FullTconts, FullOnus, FullFrame, 4, 4, 4, 8, 0);
    int unsigned read_back[10];
    bit found;

    push(model, 0, OpProfileSet, 1, 30);
    onu_set(model, 0, 3, 1, 1);
    tcont_set(model, 0, 1029, 3, SourceReport, 0, rate(40), rate(120), 1000, 1);
    push(model, 0, OpCommit);
    expect_result(model, "report setup", ResultOk, 3);

    // Map 101. Alloc-ID 1029 sits in slot 5. Demand 0, so the fixed 40
    // words alone: cost 40 + DBRu 1 + overhead 30, first record at word 30.
    // No T-CONT joins W, so the quantum is 0.
    model.strobe(100, OutcomeNone);
    expect_result(model, "report commit", ResultOk, 4);
    expect_maps(model, "report map 101", '{record(1029, 30, 41, 1, 0, 1)},
                '{record(1029, 30, 41, 1, 0, 1)});
    expect_value("report quantum 101", model.quantum(), 0);

    // Map 102. h0 = 40, demand stays 0, same map.
    model.strobe(101, OutcomeNormal);
    expect_maps(model, "report map 102", '{record(1029, 30, 41, 1, 0, 1)},
                '{record(1029, 30, 41, 1, 0, 1)});

    // A DBRu of 500 words in upstream frame 101
    model.status(101, 1029, 101, 1, 500, 0, 41);

    // Map 103. Age 1, demand 500 - h0 40 = 460. Fixed 40, assured
    // min(120, 420, 960) = 120, R = 38880 - 71 - 120 = 38689, W = 1, L = 0,
    // Q = 256 * 38689. Round 1 gives min(38689, 300, 840) = 300, which
    // fits: data 460.
    model.strobe(102, OutcomeNormal);
    expect_maps(model, "report map 103", '{record(1029, 30, 461, 1, 0, 1)},
                '{record(1029, 30, 41, 1, 0, 1)});
    expect_value("report quantum 103", model.quantum(), 256 * 38689);
    expect_value("report level 103", model.carried_level(), 256 * 38689);
    expect_value("report surplus 103", model.surplus_words(1029), 300);
    expect_value("report demand 103", model.demand_for_invariant(1029), 460);
    expect_value("report resume 103", model.resume_pointer(), 6);

    // Map 104 after map 103 went out as the fallback map: h0 = 40, the
    // fixed part only, so demand 460 - 40 = 420 and the data words 420.
    model.strobe(103, OutcomeFallback);
    expect_maps(model, "report map 104", '{record(1029, 30, 421, 1, 0, 1)},
                '{record(1029, 30, 41, 1, 0, 1)});
    expect_value("report deadline misses", model.counter(CntDeadlineMiss), 1);
    expect_value("report fallbacks", model.counter(CntFallback), 1);

    // Demand 420 and 420 data words granted. The grant took the whole
    // demand on a record of at least 16 words, so no deficit.
    model.read_tcont(1029, read_back, found);
    expect_value("report read found", found, 1);
    expect_value("report read demand and grant", read_back[8], 420 | (420 << 16));
    expect_value("report read deficit", read_back[9], 0);
    expect_value("report read live identity", read_back[4],
                 1029 | (3 << 16) | (1 << 24) | (1 << 27));

    // Map 105: h0 = 420 takes the demand to 0, fixed words alone
    model.strobe(104, OutcomeNormal);
    expect_maps(model, "report map 105", '{record(1029, 30, 41, 1, 0, 1)},
                '{record(1029, 30, 41, 1, 0, 1)});

    // Map 106: a DBRu of 900 from upstream frame 103 arrives a frame late.
    // Age 2, so both maps sent since then come off: 900 - h0 40 - h1 420
    // = 440. Fixed 40, assured 120, round 1 the remaining 280.
    model.status(104, 1029, 103, 1, 900, 0, 41);
    model.strobe(105, OutcomeNormal);
    expect_maps(model, "report map 106", '{record(1029, 30, 441, 1, 0, 1)},
                '{record(1029, 30, 41, 1, 0, 1)});
  endtask

  // Burst lists in reverse order of first allocation, PLOAMu and the
  // fallback map, small configuration
  task automatic burst_order();
    olv_model model = new(SmallTconts, SmallOnus, SmallFrame, 4, 4, 4, 8, 0);

    push(model, 19, OpProfileSet, 0, 10);
    push(model, 19, OpProfileSet, 2, 20);
    onu_set(model, 19, 1, 2, 1);
    onu_set(model, 19, 4, 0, 1);
    tcont_set(model, 19, 70, 4, SourceFixed, 0, 'h880, 0, 20, 0);
    tcont_set(model, 19, 3, 4, SourceReport, 0, 0, rate(10), 100, 0);
    tcont_set(model, 19, 9, 1, SourceFixed, 0, rate(5), 0, 5, 0);
    tcont_set(model, 19, 12, 1, SourceReport, 0, rate(2), 0, 50, 2);
    push(model, 19, OpCommit);
    expect_value("burst PLOAMu request", model.ploam_req(19, 4), 0);

    // Map 21, fixed sweep in slot order. Slot 3 (Alloc-ID 3) has no
    // demand and poll age 4, so no poll. Slot 6 (Alloc-ID 70) gets 8 words
    // of its 8.5 and opens ONU 4 with overhead 10 and PLOAMu 12. Slot 9
    // opens ONU 1 (overhead 20) with 5 words, slot 12 adds 2 words and
    // its DBRu. ONU 1 first: 12 at 20 (3 words), 9 at 23; cursor 28.
    // ONU 4: 70 at 28 + 10 + 12 = 50 with PLOAMu.
    model.strobe(20, OutcomeNone);
    expect_maps(
        model, "burst map 21",
        '{record(12, 20, 3, 1, 0, 2), record(9, 23, 5, 0, 0, 2), record(70, 50, 8, 0, 1, 0)},
        '{record(12, 20, 3, 1, 0, 2), record(9, 23, 5, 0, 0, 2), record(70, 50, 8, 0, 1, 0)});

    // A DBRu of 30 words for Alloc-ID 3
    model.status(20, 3, 20, 1, 30, 0, 1);

    // Map 22. The PLOAMu request left at the strobe. Slot 6 now has
    // 0.5 + 8.5 = 9 words. Slot 3 gets demand 30 and an assured grant of
    // min(10, 30, 100) = 10, its first allocation and the last one in the
    // pass, so it leads the burst of ONU 4: 3 at 28 + 10 = 38 (11 words),
    // 70 at 49. The fallback map keeps 70 alone, at 38.
    model.strobe(21, OutcomeNormal);
    expect_maps(model, "burst map 22",
                '{
                    record(12, 20, 3, 1, 0, 2),
                    record(9, 23, 5, 0, 0, 2),
                    record(3, 38, 11, 1, 0, 0),
                    record(70, 49, 9, 0, 0, 0)
                },
                '{
                    record(12, 20, 3, 1, 0, 2),
                    record(9, 23, 5, 0, 0, 2),
                    record(70, 38, 9, 0, 0, 0)
                });
  endtask

  // A quiet window that leaves too little room, small configuration
  task automatic quiet_shortfall();
    olv_model model = new(SmallTconts, SmallOnus, SmallFrame, 4, 4, 4, 8, 0);

    push(model, 39, OpProfileSet, 0, 4);
    onu_set(model, 39, 2, 0, 1);
    tcont_set(model, 39, 20, 2, SourceFixed, 0, rate(100), 0, 100, 0);
    tcont_set(model, 39, 21, 2, SourceReport, 0, 0, rate(50), 3000, 1);
    push(model, 39, OpCommit);

    // Map 41: fixed 100 words at 4
    model.strobe(40, OutcomeNone);
    expect_maps(model, "quiet map 41", '{record(20, 4, 100, 0, 0, 0)},
                '{record(20, 4, 100, 0, 0, 0)});

    // Requests in frame 40: a window of 3,950 words over frame 42, then
    // one too late and one malformed
    expect_value("quiet accepted", model.quiet(40, 2, 3950, 0), QuietAccepted);
    expect_value("quiet too late", model.quiet(40, 1, 10, 0), QuietTooLate);
    expect_value("quiet malformed", model.quiet(40, 3, 0, 1), QuietMalformed);
    expect_value("quiet rejects", model.counter(CntQuietReject), 2);
    model.status(40, 21, 40, 1, 200, 0, 1);

    // Map 42: R = 50. The fixed 100 (cost 104) is refused. Alloc-ID 21 has
    // demand 200, wants its assured min(50, 200, 3000) = 50 with extras
    // 1 + 4, and gets 45. Two shortfalls, no surplus round.
    model.strobe(41, OutcomeNormal);
    expect_maps(model, "quiet map 42", '{record(21, 3954, 46, 1, 0, 0)}, no_records);
    expect_value("quiet shortfalls", model.counter(CntShortfall), 2);
    expect_value("quiet shortfall flag", model.shortfall(), 1);
    expect_value("quiet quantum 42", model.quantum(), 0);
    expect_value("quiet prefix 42", model.quiet_prefix(), 3950);

    // Map 43: the window is gone. Demand 200 - 45 = 155, assured 50,
    // R = 4000 - 104 - 50 - 1 = 3845, L = 0, Q = 256 * 3845, round 1 gives
    // 105.
    // Alloc-ID 21 was allocated last, so it leads the burst.
    model.strobe(42, OutcomeNormal);
    expect_maps(model, "quiet map 43",
                '{record(21, 4, 156, 1, 0, 0), record(20, 160, 100, 0, 0, 0)},
                '{record(20, 4, 100, 0, 0, 0)});
    expect_value("quiet quantum 43", model.quantum(), 256 * 3845);
    expect_value("quiet prefix 43", model.quiet_prefix(), 0);
  endtask

  // Command checks, result codes and COMMIT ordering, small configuration
  task automatic commands();
    olv_model model = new(SmallTconts, SmallOnus, SmallFrame, 4, 4, 4, 8, 0);
    int unsigned read_back[10];
    bit found;
    bit done;

    tcont_set(model, 6, 5, 16, SourceFixed, 0, rate(1), 0, 10, 0);
    expect_result(model, "ONU out of range", ResultBadArg, 1);
    tcont_set(model, 6, 5, 0, 3, 0, rate(1), 0, 10, 0);
    expect_result(model, "source 3", ResultBadArg, 2);
    tcont_set(model, 6, 5, 0, SourceFixed, 0, 'hA80, 0, 10, 0);
    expect_result(model, "maximum below fixed rate", ResultBadArg, 3);
    tcont_set(model, 6, 5, 0, SourceFixed, 0, 'hA80, 0, 11, 0);
    expect_result(model, "first T-CONT", ResultOk, 4);
    tcont_set(model, 6, 69, 0, SourceFixed, 0, rate(1), 0, 10, 0);
    expect_result(model, "same slot", ResultSlotBusy, 5);
    push(model, 6, OpTcontDel, 69);
    expect_result(model, "delete another Alloc-ID", ResultNotFound, 6);
    onu_set(model, 6, 0, 1, 1);
    expect_result(model, "ONU", ResultOk, 7);
    push(model, 6, OpParamSet, 3, 1);
    expect_result(model, "parameter 3", ResultBadArg, 8);
    push(model, 6, OpParamSet, 0, 0);
    expect_result(model, "minimum grant 0", ResultBadArg, 9);
    push(model, 6, OpParamSet, 1, 256);
    expect_result(model, "poll interval 256", ResultBadArg, 10);
    push(model, 6, OpParamSet, 2, 35001);
    expect_result(model, "deadline 35001", ResultBadArg, 11);
    push(model, 6, OpParamSet, 0, 8);
    expect_result(model, "minimum grant 8", ResultOk, 12);
    push(model, 6, OpProfileSet, 1, 6);
    expect_result(model, "profile", ResultOk, 13);
    expect_value("refused", model.counter(CntCmdRefused), 9);
    expect_value("op 0", model.op_valid(0), 0);
    expect_value("op 8", model.op_valid(8), 1);
    expect_value("op 9", model.op_valid(9), 0);

    // A T-CONT set after the COMMIT waits for the commit phase and stays
    // in shadow; the read behind it sees it there
    push(model, 6, OpCommit);
    tcont_set(model, 6, 6, 0, SourceFixed, 0, rate(3), 0, 3, 0);
    push(model, 6, OpReadTcont, 6);
    expect_result(model, "behind the COMMIT", ResultOk, 13);
    expect_value("queued", model.queue_entries(), 3);
    expect_value("commit queued", model.commit_queued(), 1);

    // Map 8: 10 of 10.5 words at overhead 6. Minimum grant 8 is live, and
    // with W = 0 the quantum is 0.
    model.strobe(7, OutcomeNone);
    expect_result(model, "after the commit", ResultOk, 16);
    expect_value("commit applied", model.commit_queued(), 0);
    expect_maps(model, "commands map 8", '{record(5, 6, 10, 0, 0, 1)},
                '{record(5, 6, 10, 0, 0, 1)});
    expect_value("commands quantum 8", model.quantum(), 0);
    model.read_result(read_back, found, done);
    expect_value("read done", done, 1);
    expect_value("read found", found, 1);
    expect_value("read shadow", read_back[0], 6 | (1 << 27));
    expect_value("read shadow fixed", read_back[1], rate(3));
    expect_value("read shadow maximum", read_back[3], 3);
    expect_value("read live", read_back[4], 0);

    // Map 9: 0.5 + 10.5 = 11 words
    model.strobe(8, OutcomeNormal);
    expect_maps(model, "commands map 9", '{record(5, 6, 11, 0, 0, 1)},
                '{record(5, 6, 11, 0, 0, 1)});

    // Map 10: Alloc-ID 6 live, allocated after 5, so first in the burst
    push(model, 8, OpCommit);
    model.strobe(9, OutcomeNormal);
    expect_maps(model, "commands map 10", '{record(6, 6, 3, 0, 0, 1), record(5, 9, 10, 0, 0, 1)},
                '{record(6, 6, 3, 0, 0, 1), record(5, 9, 10, 0, 0, 1)});

    // READ_ONU of ONU 0: active and profile 1 in both copies
    push(model, 10, OpReadOnu, 0);
    model.read_result(read_back, found, done);
    expect_value("read ONU", read_back[0], 'h1 | (1 << 1) | (1 << 8) | (1 << 9));
    push(model, 10, OpReadOnu, 16);
    expect_result(model, "read ONU 16", ResultBadArg, 19);
    push(model, 10, OpReadTcont, 7);
    expect_result(model, "read absent T-CONT", ResultNotFound, 20);
    expect_value("refused at the end", model.counter(CntCmdRefused), 11);
  endtask

  // Traffic monitoring, probes and record drops, small configuration
  task automatic monitor();
    olv_model model = new(SmallTconts, SmallOnus, SmallFrame, 4, 4, 4, 8, 0);

    onu_set(model, 199, 5, 0, 1);
    tcont_set(model, 199, 40, 5, SourceMonitor, 0, 0, 0, 12, 1);
    push(model, 199, OpParamSet, 1, 1);
    push(model, 199, OpCommit);

    // Map 201: poll age 0 + 1 reaches the interval 1, so a probe of
    // min(16, 12) = 12 words
    model.strobe(200, OutcomeNone);
    expect_maps(model, "monitor map 201", '{record(40, 0, 12, 0, 0, 0)}, no_records);
    expect_value("monitor probe", model.probe_words(40), 12);
    expect_value("monitor probe demand", model.demand_for_invariant(40), 12);
    model.status(201, 40, 201, 0, 0, 0, 12);

    // Map 202: the record waits a frame, so another probe
    model.strobe(201, OutcomeNormal);
    expect_maps(model, "monitor map 202", '{record(40, 0, 12, 0, 0, 0)}, no_records);

    // Map 203: age 1, g = h1 = 12, count 12 >= g, so demand
    // 12 + max(6, 16) = 28. W = 1, Q = 4000, round 1 gives
    // min(4000, 28, 12) = 12.
    model.status(202, 40, 202, 1, 99, 0, 5);
    model.strobe(202, OutcomeNormal);
    expect_maps(model, "monitor map 203", '{record(40, 0, 12, 0, 0, 0)}, no_records);
    expect_value("monitor surplus 203", model.surplus_words(40), 12);
    expect_value("monitor demand 203", model.demand_for_invariant(40), 28);

    // Map 204: the DBRu counts as not-report; count 5 below g = 12 makes
    // the demand 5, granted whole though below the minimum grant
    model.strobe(203, OutcomeNormal);
    expect_maps(model, "monitor map 204", '{record(40, 0, 5, 0, 0, 0)}, no_records);
    expect_value("monitor not report", model.counter(CntDropNotReport), 1);

    // Maps 205 and 206: a record aged 4 frames is late, one for an empty
    // slot is unprovisioned, and one with a bad CRC counts twice. The
    // demand of 5 stays.
    model.status(203, 40, 200, 0, 0, 0, 3);
    model.status(203, 41, 203, 0, 0, 0, 3);
    model.status(203, 7, 203, 1, 10, 1, 3);
    expect_value("monitor bad CRC", model.counter(CntDropCrc), 1);
    model.strobe(204, OutcomeNormal);
    model.strobe(205, OutcomeNormal);
    expect_maps(model, "monitor map 206", '{record(40, 0, 5, 0, 0, 0)}, no_records);
    expect_value("monitor late", model.counter(CntDropLate), 1);
    expect_value("monitor unprovisioned", model.counter(CntDropUnprov), 2);
  endtask

  // Weighted surplus with deficits in 1/256 of a word, held grants, steps down from the carried
  // level and finishing rounds, small configuration
  task automatic weighted_surplus();
    olv_model model = new(SmallTconts, SmallOnus, SmallFrame, 4, 4, 4, 8, 0);
    int unsigned read_back[10];
    bit found;

    onu_set(model, 299, 0, 0, 1);
    tcont_set(model, 299, 1, 0, SourceReport, 0, 0, 0, 4000, 1);
    tcont_set(model, 299, 2, 0, SourceReport, 0, 0, 0, 4000, 2);
    tcont_set(model, 299, 3, 0, SourceReport, 0, 0, 0, 4000, 5);
    push(model, 299, OpCommit);
    model.strobe(299, OutcomeNone);
    expect_maps(model, "weights map 300", no_records, no_records);
    expect_value("weights level 300", model.carried_level(), 0);
    model.status(299, 1, 299, 1, 5000, 0, 1);
    model.status(299, 2, 299, 1, 5000, 0, 1);
    model.status(299, 3, 299, 1, 5000, 0, 1);

    // Map 301 starts from L = 0: W = 8, E = 3 DBRu words, S = 0, so
    // Q = floor(256 * 3997 / 8) = 127,904 (499.625 words). Alloc-ID 1 takes
    // 499 and keeps 160 (R 3500), 2 takes 999 and keeps 64 (R 2500), 3 takes
    // 2498 and keeps 32 (R 1). Round 2 has W = 8, n = 3 and E = 0, so
    // Q = floor(256 * 4 / 8) = 128, and slot 1 takes one word on its record
    // of 499 (deficit 32), which ends the room at P = 2 with the round
    // unfinished. L = 127,904 + 128.
    model.strobe(300, OutcomeNormal);
    expect_maps(model, "weights map 301",
                '{
                    record(3, 0, 2499, 1, 0, 0),
                    record(2, 2499, 1000, 1, 0, 0),
                    record(1, 3499, 501, 1, 0, 0)
                },
                no_records);
    expect_value("weights quantum 301", model.quantum(), 127904);
    expect_value("weights rounds 301", model.rounds_run(), 2);
    expect_value("weights round 2 quantum 301", model.round_quantum(2), 128);
    expect_value("weights round 3 quantum 301", model.round_quantum(3), 0);
    expect_value("weights level 301", model.carried_level(), 128032);
    expect_value("weights resume 301", model.resume_pointer(), 2);
    expect_value("weights turn 301", model.resume_turn_open(), 0);
    expect_value("weights unfinished 301", model.round_unfinished(), 1);
    expect_value("weights unfinished quantum 301", model.unfinished_round_quantum(), 128);
    model.read_tcont(1, read_back, found);
    expect_value("weights deficit of slot 1, 301", read_back[9], 32);
    model.read_tcont(3, read_back, found);
    expect_value("weights deficit 301", read_back[9], 32);

    // Map 302: demands 4500, 4001 and 2502, S = 32 + 64 + 32. Slot 1 is below
    // P and counts at L with 128,064 (500 words), slots 2 and 3 at L + 128
    // with 256,384 and 640,832, of which slot 3 can use its 2502 words
    // (640,512). F = 1,024,960 exceeds 256 * (R - E_L) = 1,023,232 by 1,728
    // with W_L = 3, so Q = 128,032 - 576 = 127,456. The finishing round at 128
    // holds slots 2 and 3 at 320 and 672. The fresh round gives 1 498, 2 997
    // and 3 2492, each with no fraction left, and leaves R = 10. The next
    // round has Q = floor(256 * 13 / 8) = 416: slot 1 takes 1 (deficit 160),
    // slot 2 takes 3 (deficit 64), and slot 3's candidate of 8 is cut to the
    // 6 words left (deficit 544), so P = 3 with its turn open.
    model.strobe(301, OutcomeNormal);
    expect_maps(model, "weights map 302",
                '{
                    record(3, 0, 2499, 1, 0, 0),
                    record(2, 2499, 1001, 1, 0, 0),
                    record(1, 3500, 500, 1, 0, 0)
                },
                no_records);
    expect_value("weights finishing 302", model.finishing_round(), 1);
    expect_value("weights rounds 302", model.rounds_run(), 3);
    expect_value("weights quantum 302", model.quantum(), 127456);
    expect_value("weights round 1 quantum 302", model.round_quantum(1), 128);
    expect_value("weights fresh quantum 302", model.fresh_quantum(1), 127456);
    expect_value("weights largest quantum 302", model.largest_quantum(), 127456);
    expect_value("weights level 302", model.carried_level(), 128000);
    expect_value("weights resume 302", model.resume_pointer(), 3);
    expect_value("weights turn 302", model.resume_turn_open(), 1);
    expect_value("weights unfinished 302", model.round_unfinished(), 1);
    expect_value("weights unfinished quantum 302", model.unfinished_round_quantum(), 416);
    model.read_tcont(2, read_back, found);
    expect_value("weights deficit 302", read_back[9], 64);
    model.read_tcont(3, read_back, found);
    expect_value("weights cut deficit 302", read_back[9], 544);
    expect_value("weights demand 302", read_back[8] & 'hFFFF, 2502);

    // Map 303 after new reports of 5000: demands 4501, 4000 and 2502. Slot 3
    // is at P with its turn open and counts at L: F = 128,160 + 256,064 +
    // 640,512 exceeds 1,023,232 by 1,504, and Q = 128,000 - 502 = 127,498. In
    // the finishing round slot 3 has its deficit alone, a candidate of 2 words
    // on an empty record, and is held. The fresh round gives 1 498 (deficit
    // 170), 2 996 (deficit 84) and 3 2492 (deficit 82, R 11), and the next one
    // at 448 gives 1 two words and 2 three, and cuts 3 to the last 6 (deficit
    // 786) at P = 3.
    model.status(301, 1, 301, 1, 5000, 0, 1);
    model.status(301, 2, 301, 1, 5000, 0, 1);
    model.status(301, 3, 301, 1, 5000, 0, 1);
    model.strobe(302, OutcomeNormal);
    expect_maps(model, "weights map 303",
                '{
                    record(3, 0, 2499, 1, 0, 0),
                    record(2, 2499, 1000, 1, 0, 0),
                    record(1, 3499, 501, 1, 0, 0)
                },
                no_records);
    expect_value("weights quantum 303", model.quantum(), 127498);
    expect_value("weights round 1 quantum 303", model.round_quantum(1), 416);
    expect_value("weights level 303", model.carried_level(), 128362);
    expect_value("weights resume 303", model.resume_pointer(), 3);
    expect_value("weights turn 303", model.resume_turn_open(), 1);
    model.read_tcont(3, read_back, found);
    expect_value("weights held then cut deficit 303", read_back[9], 786);
    model.read_tcont(1, read_back, found);
    expect_value("weights deficit 303", read_back[9], 106);
  endtask

  // A second surplus round, small configuration
  task automatic second_round();
    olv_model model = new(SmallTconts, SmallOnus, SmallFrame, 4, 4, 4, 8, 0);

    onu_set(model, 9, 0, 0, 1);
    tcont_set(model, 9, 1, 0, SourceReport, 0, 0, 0, 4000, 1);
    tcont_set(model, 9, 2, 0, SourceReport, 0, 0, 0, 4000, 1);
    push(model, 9, OpCommit);
    model.strobe(9, OutcomeNone);
    model.status(9, 1, 9, 1, 100, 0, 1);
    model.status(9, 2, 9, 1, 5000, 0, 1);

    // Map 11: W = 2, E = 2, Q = floor(256 * 3998 / 2) = 256 * 1999. Alloc-ID
    // 1 takes its 100 (R 3899), 2 takes 1999 (R 1899) and stays in W. Round 2
    // has W = 1, n = 1, E = 0 and Q = 256 * 1900: Alloc-ID 2 wants
    // min(1900, 3001, 2001) = 1900, one word more than the room, and is cut to
    // 1899 with a deficit of 256. The cut leaves round 2 unfinished at P = 2
    // with its turn open.
    model.strobe(10, OutcomeNormal);
    expect_maps(model, "second round map 11",
                '{record(2, 0, 3899, 1, 0, 0), record(1, 3899, 101, 1, 0, 0)}, no_records);
    expect_value("second round quantum", model.quantum(), 256 * 1999);
    expect_value("second round quantum 2", model.round_quantum(2), 256 * 1900);
    expect_value("second round level", model.carried_level(), 256 * (1999 + 1900));
    expect_value("second round quantum 3", model.round_quantum(3), 0);
    expect_value("second round rounds", model.rounds_run(), 2);
    expect_value("second round resume", model.resume_pointer(), 2);
    expect_value("second round turn", model.resume_turn_open(), 1);
    expect_value("second round unfinished", model.round_unfinished(), 1);
    begin
      int unsigned read_back[10];
      bit found;
      model.read_tcont(2, read_back, found);
      expect_value("second round deficit", read_back[9], 256);
    end
  endtask

  // A candidate raised to a record of G that cannot fit in the room left is passed by, small
  // configuration
  task automatic minimum_grant();
    olv_model model = new(SmallTconts, SmallOnus, SmallFrame, 4, 4, 4, 8, 0);
    int unsigned read_back[10];
    bit found;

    onu_set(model, 59, 0, 0, 1);
    tcont_set(model, 59, 1, 0, SourceFixed, 0, rate(3989), 0, 3989, 0);
    tcont_set(model, 59, 2, 0, SourceReport, 0, 0, 0, 1000, 1);
    push(model, 59, OpCommit);
    model.strobe(60, OutcomeNone);
    expect_maps(model, "minimum grant map 61", '{record(1, 0, 3989, 0, 0, 0)},
                '{record(1, 0, 3989, 0, 0, 0)});
    model.status(60, 2, 60, 1, 100, 0, 1);

    // Map 62: R = 11, W = 1, E = 1, L = 0, so Q = 256 * 10 = 2,560. Alloc-ID
    // 2 has a candidate of 10 words on an empty record, at least half of 16,
    // so it is raised to 16. With its DBRu that does not fit, and the 10 words
    // left would make a record below 16, so the slot is passed by with 2,560
    // and P stays at 0. It sits out the next round's W, so no second round
    // runs. L = 2,560.
    model.strobe(61, OutcomeNormal);
    expect_maps(model, "minimum grant map 62", '{record(1, 0, 3989, 0, 0, 0)},
                '{record(1, 0, 3989, 0, 0, 0)});
    model.read_tcont(2, read_back, found);
    expect_value("minimum grant quantum 62", model.quantum(), 2560);
    expect_value("minimum grant rounds 62", model.rounds_run(), 1);
    expect_value("minimum grant round 2 quantum 62", model.round_quantum(2), 0);
    expect_value("minimum grant deficit 62", read_back[9], 2560);
    expect_value("minimum grant resume 62", model.resume_pointer(), 0);
    expect_value("minimum grant turn 62", model.resume_turn_open(), 0);
    expect_value("minimum grant unfinished 62", model.round_unfinished(), 0);
    expect_value("minimum grant level 62", model.carried_level(), 2560);

    // Map 63: at A_L = 2,560 + 2,560 the slot's candidate of 20 words passes
    // and adds 5,120 to F against 256 * (R - E_L) = 2,560 with W_L = 1, and
    // the step from L lands at 0. The fresh round runs at 0, the slot is
    // raised and passed by again with its deficit of 2,560, and L = 0.
    model.strobe(62, OutcomeNormal);
    expect_maps(model, "minimum grant map 63", '{record(1, 0, 3989, 0, 0, 0)},
                '{record(1, 0, 3989, 0, 0, 0)});
    model.read_tcont(2, read_back, found);
    expect_value("minimum grant deficit 63", read_back[9], 2560);
    expect_value("minimum grant quantum 63", model.quantum(), 0);
    expect_value("minimum grant rounds 63", model.rounds_run(), 1);
    expect_value("minimum grant level 63", model.carried_level(), 0);

    // Map 64: report age 2 with demand brings a poll, which leads the burst.
    // Only 10 words of room are left, the start from L = 0 has
    // 256 * 10 - S = 0 and runs at 0, and the slot is passed by again with
    // 2,560.
    model.strobe(63, OutcomeNormal);
    expect_maps(model, "minimum grant map 64",
                '{record(2, 0, 1, 1, 0, 0), record(1, 1, 3989, 0, 0, 0)},
                '{record(2, 0, 1, 1, 0, 0), record(1, 1, 3989, 0, 0, 0)});
    model.read_tcont(2, read_back, found);
    expect_value("minimum grant deficit 64", read_back[9], 2560);
    expect_value("minimum grant level 64", model.carried_level(), 0);
  endtask

  // ONU 0 on profile 0, a fixed T-CONT (Alloc-ID 1) that leaves `room` words, G and no polls
  function automatic void fixed_room(olv_model model, int frame, int room, int min_grant);
    onu_set(model, frame, 0, 0, 1);
    push(model, frame, OpParamSet, 0, min_grant);
    push(model, frame, OpParamSet, 1, 255);
    tcont_set(model, frame, 1, 0, SourceFixed, 0, rate(SmallFrame - room), 0, SmallFrame - room, 0);
  endfunction

  function automatic void reports(olv_model model, int frame, int first, int last, int bufocc);
    for (int alloc_id = first; alloc_id <= last; alloc_id++)
      model.status(frame, alloc_id, frame, 1, bufocc, 0, 1);
  endfunction

  // A candidate that fails the minimum grant is raised to its smallest record once its allowance
  // reaches half of it, and the rest of the record is a debt that later quanta pay back, small
  // configuration
  task automatic raised_record();
    olv_model model = new(SmallTconts, SmallOnus, SmallFrame, 4, 4, 4, 8, 0);
    int unsigned read_back[10];
    bit found;

    fixed_room(model, 699, 130, 64);
    tcont_set(model, 699, 2, 0, SourceReport, 0, 0, 0, 1000, 1);
    tcont_set(model, 699, 3, 0, SourceReport, 0, 0, 0, 1000, 3);
    push(model, 699, OpCommit);
    model.strobe(700, OutcomeNone);
    expect_maps(model, "raise map 701", '{record(1, 0, 3870, 0, 0, 0)},
                '{record(1, 0, 3870, 0, 0, 0)});
    reports(model, 700, 2, 3, 5000);

    // Map 702 from L = 0: R = 130, W = 4, E = 2, so Q = 256 * 128 / 4 = 8,192.
    // Alloc-ID 2 has 32 words, exactly half of G = 64, and is raised to 64
    // with a debt of 8,192 (R 65). Alloc-ID 3 wants 96 and is cut to the 64
    // left, keeping 24,576 - 16,384 = 8,192 with its turn open.
    model.strobe(701, OutcomeNormal);
    expect_maps(model, "raise map 702",
                '{
                    record(3, 0, 65, 1, 0, 0),
                    record(2, 65, 65, 1, 0, 0),
                    record(1, 130, 3870, 0, 0, 0)
                },
                '{record(1, 0, 3870, 0, 0, 0)});
    expect_value("raise quantum 702", model.quantum(), 8192);
    expect_value("raise rounds 702", model.rounds_run(), 1);
    expect_value("raise level 702", model.carried_level(), 8192);
    expect_value("raise resume 702", model.resume_pointer(), 3);
    expect_value("raise turn 702", model.resume_turn_open(), 1);
    expect_value("raise unfinished quantum 702", model.unfinished_round_quantum(), 8192);
    model.read_tcont(2, read_back, found);
    expect_value("raise debt 702", int'(read_back[9]), -8192);
    expect_value("raise debt bits 702", read_back[9], 32'hFFFF_E000);
    model.read_tcont(3, read_back, found);
    expect_value("raise cut deficit 702", read_back[9], 8192);

    // Map 703: Alloc-ID 2 lies below P and counts at L with A_L = 0, which
    // fails, so W_L = 1. Alloc-ID 3 at P with its turn open has
    // A_L = 8,192 + 3 * 8,192 and adds 32,768 to F, W_L = 4 and E_L = 1. The
    // step up gives Q = 8,192 + (256 * 129 - 32,768) / 4 = 8,256. In the
    // finishing round Alloc-ID 3 has 32 words on its deficit alone and is
    // raised to 64 (debt 8,192, R 65). Fresh round 1 leaves Alloc-ID 2 at
    // -8,192 + 8,256 = 64, held, and gives Alloc-ID 3 64 on 16,576 (keeps
    // 192, R 1). Round 2 has E = 0 and Q = 256 * 3 / 4 = 192: Alloc-ID 2 pays
    // on to 256, and Alloc-ID 3 is cut to the last word (keeps 512).
    reports(model, 701, 2, 3, 5000);
    model.strobe(702, OutcomeNormal);
    expect_maps(model, "raise map 703", '{record(3, 0, 130, 1, 0, 0), record(1, 130, 3870, 0, 0, 0)},
                '{record(1, 0, 3870, 0, 0, 0)});
    expect_value("raise finishing 703", model.finishing_round(), 1);
    expect_value("raise rounds 703", model.rounds_run(), 3);
    expect_value("raise quantum 703", model.quantum(), 8256);
    expect_value("raise round 3 quantum 703", model.round_quantum(3), 192);
    expect_value("raise level 703", model.carried_level(), 16640);
    expect_value("raise resume 703", model.resume_pointer(), 3);
    expect_value("raise turn 703", model.resume_turn_open(), 1);
    model.read_tcont(2, read_back, found);
    expect_value("raise debt paid 703", read_back[9], 256);
    model.read_tcont(3, read_back, found);
    expect_value("raise cut deficit 703", read_back[9], 512);

    // Map 704: at L = 16,640 Alloc-ID 2 has A_L = 16,896 and Alloc-ID 3
    // 512 + 3 * 16,640 = 50,432, both pass, so F = 67,328 with E_L = 2 and
    // W_L = 4, and the step down gives Q = 16,640 - 34,560 / 4 = 8,000. The
    // finishing round holds Alloc-ID 3 at 512. In the fresh round the held
    // Alloc-ID 2 reaches 8,256, just over half its record, and takes 64 with
    // a debt of 8,128 (R 65). Alloc-ID 3 wants 95 on 24,512 and is cut to 64.
    reports(model, 702, 2, 3, 5000);
    model.strobe(703, OutcomeNormal);
    expect_maps(model, "raise map 704",
                '{
                    record(3, 0, 65, 1, 0, 0),
                    record(2, 65, 65, 1, 0, 0),
                    record(1, 130, 3870, 0, 0, 0)
                },
                '{record(1, 0, 3870, 0, 0, 0)});
    expect_value("raise quantum 704", model.quantum(), 8000);
    expect_value("raise rounds 704", model.rounds_run(), 2);
    expect_value("raise level 704", model.carried_level(), 8192);
    expect_value("raise turn 704", model.resume_turn_open(), 1);
    model.read_tcont(2, read_back, found);
    expect_value("raise debt 704", int'(read_back[9]), -8128);
    model.read_tcont(3, read_back, found);
    expect_value("raise cut deficit 704", read_back[9], 8128);
  endtask

  // A grant of the whole remaining demand at G or more clears the deficit but keeps a debt,
  // small configuration
  task automatic whole_demand_debt();
    olv_model model = new(SmallTconts, SmallOnus, SmallFrame, 4, 4, 4, 8, 0);
    int unsigned read_back[10];
    bit found;

    fixed_room(model, 799, 200, 64);
    tcont_set(model, 799, 2, 0, SourceReport, 0, 0, 0, 1000, 1);
    tcont_set(model, 799, 3, 0, SourceReport, 0, 0, 0, 1000, 3);
    push(model, 799, OpCommit);
    model.strobe(800, OutcomeNone);
    model.status(800, 2, 800, 1, 64, 0, 1);
    model.status(800, 3, 800, 1, 80, 0, 1);

    // Map 802: Q = 256 * 198 / 4 = 12,672. Alloc-ID 2 has 49 words, is raised
    // to its whole demand of 64 and keeps min(0, 12,672 - 16,384) = -3,712.
    // Alloc-ID 3 takes its whole demand of 80 on 38,016 and keeps
    // min(0, 17,536) = 0. Neither is open after that, so one round runs.
    model.strobe(801, OutcomeNormal);
    expect_maps(model, "whole demand map 802",
                '{
                    record(3, 0, 81, 1, 0, 0),
                    record(2, 81, 65, 1, 0, 0),
                    record(1, 146, 3800, 0, 0, 0)
                },
                '{record(1, 0, 3800, 0, 0, 0)});
    expect_value("whole demand quantum 802", model.quantum(), 12672);
    expect_value("whole demand rounds 802", model.rounds_run(), 1);
    expect_value("whole demand resume 802", model.resume_pointer(), 4);
    model.read_tcont(2, read_back, found);
    expect_value("whole demand debt 802", int'(read_back[9]), -3712);
    model.read_tcont(3, read_back, found);
    expect_value("whole demand cleared 802", read_back[9], 0);
  endtask

  // The last fresh round has a quantum of at least 256 * G, so held slots get their records
  // there, small configuration
  task automatic last_round_floor();
    olv_model model = new(SmallTconts, SmallOnus, SmallFrame, 4, 4, 4, 8, 0);
    int unsigned read_back[10];
    bit found;

    fixed_room(model, 899, 72, 64);
    for (int alloc_id = 2; alloc_id < 18; alloc_id++)
      tcont_set(model, 899, alloc_id, 0, SourceReport, 0, 0, 0, 1000, 1);
    push(model, 899, OpCommit);
    model.strobe(900, OutcomeNone);
    reports(model, 900, 2, 17, 5000);

    // Map 902: R = 72, W = 16 and E = 16, so Q = 256 * 56 / 16 = 896. Every
    // slot is held, and rounds 2 and 3 have E = 0 and Q = 256 * 88 / 16 =
    // 1,408, which leaves them at 3,712. Round 4 would have 1,408 too, 20
    // words with nothing granted, but as the last fresh round it runs at
    // 256 * 64. Alloc-ID 2 then wants 78 words and is cut to the 71 left
    // (keeps 20,096 - 18,176 = 1,920).
    model.strobe(901, OutcomeNormal);
    expect_maps(model, "floor map 902", '{record(2, 0, 72, 1, 0, 0), record(1, 72, 3928, 0, 0, 0)},
                '{record(1, 0, 3928, 0, 0, 0)});
    expect_value("floor rounds 902", model.rounds_run(), 4);
    expect_value("floor quantum 902", model.quantum(), 896);
    expect_value("floor round 2 quantum 902", model.round_quantum(2), 1408);
    expect_value("floor round 3 quantum 902", model.round_quantum(3), 1408);
    expect_value("floor round 4 quantum 902", model.round_quantum(4), 16384);
    expect_value("floor level 902", model.carried_level(), 20096);
    expect_value("floor resume 902", model.resume_pointer(), 2);
    expect_value("floor turn 902", model.resume_turn_open(), 1);
    expect_value("floor unfinished quantum 902", model.unfinished_round_quantum(), 16384);
    model.read_tcont(2, read_back, found);
    expect_value("floor cut deficit 902", read_back[9], 1920);
    model.read_tcont(3, read_back, found);
    expect_value("floor held deficit 902", read_back[9], 3712);
  endtask

  // Under the hold a grant that would leave R below the reserve is cut down to keep it, or passed
  // by when what is left fails the minimum grant. The absorber is on ONU 1 (overhead 20) behind a
  // T-CONT capped at 30 words on ONU 0, whose burst the fixed T-CONT opens. Reserve 16 + 20 + 13.
  function automatic olv_model reserve_population(int room);
    olv_model model = new(SmallTconts, SmallOnus, SmallFrame, 4, 4, 4, 8, 0);
    push(model, 999, OpProfileSet, 1, 20);
    fixed_room(model, 999, room, 16);
    onu_set(model, 999, 1, 1, 1);
    tcont_set(model, 999, 2, 0, SourceReport, 0, 0, 0, 30, 1);
    tcont_set(model, 999, 3, 1, SourceReport, 0, 0, 0, 1000, 1);
    push(model, 999, OpCommit);
    model.strobe(1000, OutcomeNone);
    reports(model, 1000, 2, 3, 5000);
    return model;
  endfunction

  task automatic reserve_cut();
    olv_model model = reserve_population(75);
    int unsigned read_back[10];
    bit found;

    // Map 1002, R = 75: E = 22 and Q = 256 * 53 / 2 = 6,784. Alloc-ID 2
    // would take 26 words and leave 48, so it is cut down to 75 - 1 - 49 = 25
    // (keeps 384, R 49). Alloc-ID 3 takes 26 with 21 extras and is left an
    // absorber with its burst open, so the hold ends (keeps 128, R 2). Round 2
    // has E = 0 and Q = 256 * 4 / 2 = 512, and Alloc-ID 2 is cut to the last
    // 2 words of its 3.
    model.strobe(1001, OutcomeNormal);
    expect_maps(model, "reserve cut map 1002",
                '{
                    record(2, 0, 28, 1, 0, 0),
                    record(1, 28, 3925, 0, 0, 0),
                    record(3, 3973, 27, 1, 0, 1)
                },
                '{record(1, 0, 3925, 0, 0, 0)});
    expect_value("reserve cut reserve", model.reserve(), 49);
    expect_value("reserve cut held", model.reserve_held(), 1);
    expect_value("reserve cut ended", model.reserve_hold_ended(), 1);
    expect_value("reserve cut grants cut", model.reserve_cut_count(), 1);
    expect_value("reserve cut passed", model.reserve_passed_count(), 0);
    expect_value("reserve cut surplus", model.surplus_words(2), 27);
    expect_value("reserve cut level", model.carried_level(), 6784 + 512);
    model.read_tcont(2, read_back, found);
    expect_value("reserve cut deficit", read_back[9], 384);

    // Map 1002, R = 60: Q = 256 * 38 / 2 = 4,864. Alloc-ID 2 would leave 40,
    // and cut down to 10 it fails G, so it is passed by with 4,864. Alloc-ID 3
    // takes 19 and ends the hold (R 20). Round 2 has W = n = 1 and
    // Q = 256 * 21 = 5,376, and Alloc-ID 2 is cut to 19 of its 30 words
    // (keeps 10,240 - 4,864).
    model = reserve_population(60);
    model.strobe(1001, OutcomeNormal);
    expect_maps(model, "reserve pass map 1002",
                '{
                    record(2, 0, 20, 1, 0, 0),
                    record(1, 20, 3940, 0, 0, 0),
                    record(3, 3980, 20, 1, 0, 1)
                },
                '{record(1, 0, 3940, 0, 0, 0)});
    expect_value("reserve pass held", model.reserve_held(), 1);
    expect_value("reserve pass ended", model.reserve_hold_ended(), 1);
    expect_value("reserve pass grants cut", model.reserve_cut_count(), 0);
    expect_value("reserve pass passed", model.reserve_passed_count(), 1);
    expect_value("reserve pass round 2 quantum", model.round_quantum(2), 5376);
    model.read_tcont(2, read_back, found);
    expect_value("reserve pass deficit", read_back[9], 5376);
  endtask

  // Hints and PLOAMu requests across fallback maps, co build, small
  // configuration
  task automatic hints();
    olv_model model = new(SmallTconts, SmallOnus, SmallFrame, 4, 4, 4, 8, 1);

    onu_set(model, 499, 0, 0, 1);
    tcont_set(model, 499, 8, 0, SourceReport, 1, 0, rate(30), 500, 0);
    tcont_set(model, 499, 9, 0, SourceReport, 0, 0, rate(30), 500, 0);
    push(model, 499, OpCommit);

    // Map 501: nothing to send
    model.strobe(500, OutcomeNone);
    expect_maps(model, "hints map 501", no_records, no_records);
    model.hint(500, 8, 2, 200);
    model.hint(500, 9, 2, 200);
    model.hint(500, 8, 5, 10);
    model.hint(500, 8, 1, 10);
    expect_value("hints rejected", model.counter(CntHintReject), 2);

    // Map 502: the hint raises the demand of 8 to 200, assured 30. The
    // hint for 9 is dropped because 9 is not hint-enabled.
    model.strobe(501, OutcomeNormal);
    expect_maps(model, "hints map 502", '{record(8, 0, 31, 1, 0, 0)}, no_records);
    expect_value("hints dropped", model.counter(CntHintDrop), 1);
    expect_value("hints PLOAMu", model.ploam_req(501, 0), 0);

    // Map 503: demand 200 - 30 = 170 with report age 3, so a poll in the
    // fixed sweep opens the burst with PLOAMu at 12, then assured 30
    model.strobe(502, OutcomeNormal);
    expect_maps(model, "hints map 503", '{record(8, 12, 31, 1, 1, 0)},
                '{record(8, 12, 1, 1, 1, 0)});

    // Map 504 after the fallback map: the poll opened the burst in the
    // fixed sweep, so the request is gone. h0 = 0, demand stays 170.
    model.strobe(503, OutcomeFallback);
    expect_maps(model, "hints map 504", '{record(8, 0, 31, 1, 0, 0)}, '{record(8, 0, 1, 1, 0, 0)});
    expect_value("hints PLOAMu again", model.ploam_req(503, 0), 0);
    model.hint(503, 8, 2, 90);

    // Map 505: report age 5 clears the demand, then the hint sets it to
    // 90. The burst opens in the assured sweep with PLOAMu.
    model.strobe(504, OutcomeNormal);
    expect_maps(model, "hints map 505", '{record(8, 12, 31, 1, 1, 0)}, no_records);
    model.hint(504, 8, 2, 50);

    // Map 506 after the fallback map 505, which did not carry that burst:
    // the request is still pending and charged again
    model.strobe(505, OutcomeFallback);
    expect_maps(model, "hints map 506", '{record(8, 12, 31, 1, 1, 0)}, no_records);
    expect_value("hints fallbacks", model.counter(CntFallback), 2);
  endtask

  // Rounds that the room ends, a finishing round across a pass with a shortfall, steps down and
  // up from the carried level, and a commit that renews a slot, small configuration
  task automatic cut_turn();
    olv_model model = new(SmallTconts, SmallOnus, SmallFrame, 4, 4, 4, 8, 0);
    int unsigned read_back[10];
    bit found;

    push(model, 0, OpProfileSet, 1, 20);
    onu_set(model, 0, 0, 0, 1);
    onu_set(model, 0, 1, 1, 1);
    tcont_set(model, 0, 4, 0, SourceReport, 0, 0, 0, 4000, 2);
    tcont_set(model, 0, 9, 1, SourceReport, 0, 0, 0, 4000, 1);
    tcont_set(model, 0, 20, 0, SourceFixed, 0, rate(100), 0, 100, 0);
    push(model, 0, OpCommit);

    // Map 1: the fixed 100 words alone. W = 0, so round 1 runs with Q = 0.
    model.strobe(0, OutcomeNone);
    expect_maps(model, "cut map 1", '{record(20, 0, 100, 0, 0, 0)}, '{record(20, 0, 100, 0, 0, 0)});
    expect_value("cut quantum 1", model.quantum(), 0);
    expect_value("cut turn 1", model.resume_turn_open(), 0);
    model.status(0, 4, 0, 1, 3000, 0, 1);
    model.status(0, 9, 0, 1, 3000, 0, 1);

    // Map 2: demands 3000 and 3000, fixed 100 opens ONU 0, R = 3900. W = 3
    // and E = 22 (two DBRu words and the overhead 20 of ONU 1), so
    // Q = floor(256 * 3878 / 3) = 330,922. Slot 4 takes 2585 and keeps 84
    // (R 1314), slot 9 takes 1292 and keeps 170, which just fits (R 1).
    // Round 2 has W = 3, n = 2 and Q = floor(256 * 3 / 3) = 256, and slot 4's
    // candidate of 2 words is cut to the last one (deficit 340), so the round
    // is unfinished at P = 4 with its turn open.
    model.strobe(1, OutcomeNormal);
    expect_maps(model, "cut map 2",
                '{
                    record(4, 0, 2587, 1, 0, 0),
                    record(20, 2587, 100, 0, 0, 0),
                    record(9, 2707, 1293, 1, 0, 1)
                },
                '{record(20, 0, 100, 0, 0, 0)});
    expect_value("cut quantum 2", model.quantum(), 330922);
    expect_value("cut rounds 2", model.rounds_run(), 2);
    expect_value("cut level 2", model.carried_level(), 331178);
    expect_value("cut resume 2", model.resume_pointer(), 4);
    expect_value("cut turn 2", model.resume_turn_open(), 1);
    expect_value("cut unfinished 2", model.round_unfinished(), 1);
    expect_value("cut unfinished quantum 2", model.unfinished_round_quantum(), 256);
    expect_value("cut surplus 2", model.surplus_words(9), 1292);
    model.read_tcont(9, read_back, found);
    expect_value("cut deficit 2", read_back[9], 170);

    // Map 3: a quiet window of 3950 words refuses the fixed grant, so no
    // surplus round runs and the level, pointer, open turn and unfinished
    // round stay
    expect_value("cut quiet window", model.quiet(1, 2, 3950, 0), QuietAccepted);
    model.strobe(2, OutcomeNormal);
    expect_maps(model, "cut map 3", no_records, no_records);
    expect_value("cut shortfall 3", model.shortfall(), 1);
    expect_value("cut quantum 3", model.quantum(), 0);
    expect_value("cut largest quantum 3", model.largest_quantum(), 0);
    expect_value("cut level 3", model.carried_level(), 331178);
    expect_value("cut resume 3", model.resume_pointer(), 4);
    expect_value("cut turn 3", model.resume_turn_open(), 1);
    expect_value("cut unfinished 3", model.round_unfinished(), 1);

    // Map 4: new reports of 4000 and 3000 with h0 = 0, R = 3900 after the
    // fixed grant, S = 340 + 170. Slot 4 is at P with its turn open and
    // counts at L with 662,696, slot 9 is past P and counts at L + 256 with
    // 331,604. F exceeds 256 * (R - E_L) = 992,768 by 1,532, so
    // Q = 331,178 - ceil(1,532 / 3) = 330,667. The finishing round at 256
    // gives slot 4 its deficit alone and slot 9 426, one word each on empty
    // records, so both are held. The fresh round gives slot 4 2584 (deficit
    // 170, R 1315) and slot 9 1293 with its DBRu and overhead (deficit 85,
    // R 1). The next round at 256 cuts slot 4 to the last word (deficit 426)
    // at P = 4.
    model.status(2, 4, 2, 1, 4000, 0, 1);
    model.status(2, 9, 2, 1, 3000, 0, 1);
    model.strobe(3, OutcomeNormal);
    expect_maps(model, "cut map 4",
                '{
                    record(4, 0, 2586, 1, 0, 0),
                    record(20, 2586, 100, 0, 0, 0),
                    record(9, 2706, 1294, 1, 0, 1)
                },
                '{record(20, 0, 100, 0, 0, 0)});
    expect_value("cut finishing 4", model.finishing_round(), 1);
    expect_value("cut quantum 4", model.quantum(), 330667);
    expect_value("cut rounds 4", model.rounds_run(), 3);
    expect_value("cut round 1 quantum 4", model.round_quantum(1), 256);
    expect_value("cut round 2 quantum 4", model.round_quantum(2), 330667);
    expect_value("cut largest quantum 4", model.largest_quantum(), 330667);
    expect_value("cut level 4", model.carried_level(), 331179);
    expect_value("cut surplus 4", model.surplus_words(9), 1293);
    expect_value("cut resume 4", model.resume_pointer(), 4);
    expect_value("cut turn 4", model.resume_turn_open(), 1);
    expect_value("cut unfinished quantum 4", model.unfinished_round_quantum(), 256);
    model.read_tcont(4, read_back, found);
    expect_value("cut deficit of slot 4, 4", read_back[9], 426);
    model.read_tcont(9, read_back, found);
    expect_value("cut deficit 4", read_back[9], 85);

    // Slot 4 goes to Alloc-ID 68 on the same ONU. The commit resets its
    // state, deficit included, and leaves the record of Alloc-ID 4 stored,
    // to be dropped as unprovisioned.
    model.status(3, 4, 3, 1, 3000, 0, 1);
    model.status(3, 9, 3, 1, 3000, 0, 1);
    push(model, 3, OpTcontDel, 4);
    push(model, 3, OpCommit);
    tcont_set(model, 3, 68, 0, SourceReport, 0, 0, 0, 4000, 2);
    push(model, 3, OpCommit);

    // Map 5: slot 9 reports 3000, less h0 1293 gives 1707, and it is the
    // only one in W. Past P it counts at L + 256 with 331,520 of its 1707
    // words, so F = 331,520, E_L = 21, W_L = 1 and the step up gives
    // Q = 331,179 + 256 * 3879 - 331,520 = 992,683. The finishing round at 256
    // passes the renewed slot 4, which wants nothing, closes its turn and
    // holds slot 9 at 341, and the fresh round gives slot 9 the rest of its
    // demand on a record above 16 words, so its deficit is 0.
    model.strobe(4, OutcomeNormal);
    expect_maps(model, "cut map 5", '{record(20, 0, 100, 0, 0, 0), record(9, 120, 1708, 1, 0, 1)},
                '{record(20, 0, 100, 0, 0, 0)});
    expect_value("cut quantum 5", model.quantum(), 992683);
    expect_value("cut rounds 5", model.rounds_run(), 2);
    expect_value("cut level 5", model.carried_level(), 256 + 992683);
    expect_value("cut unfinished 5", model.round_unfinished(), 0);
    expect_value("cut unprovisioned 5", model.counter(CntDropUnprov), 1);
    expect_value("cut resume 5", model.resume_pointer(), 10);
    expect_value("cut turn 5", model.resume_turn_open(), 0);
    model.read_tcont(68, read_back, found);
    expect_value("cut renewed slot", read_back[8], 0);
    expect_value("cut renewed deficit", read_back[9], 0);
    model.read_tcont(9, read_back, found);
    expect_value("cut deficit 5", read_back[9], 0);
  endtask

  // Records of the worked example: a capped T-CONT gets 10 words, an uncapped one its entry of
  // `uncapped`. Each burst lists its T-CONTs from the highest slot down, since round 1 opens them
  // in slot order, except that slot 1,023 comes last in its burst when a finishing round gave it
  // its first allocation.
  function automatic void water_records(int uncapped[int], bit last_first,
                                        output model_rec_t expected[$]);
    int cursor = 0;
    expected.delete();
    for (int onu = 0; onu < FullOnus; onu++) begin
      int slots[$];
      cursor += 40;
      for (int alloc_id = onu + 768; alloc_id >= 0; alloc_id -= 256) slots.push_back(alloc_id);
      if (last_first && onu == FullOnus - 1) begin
        void'(slots.pop_front());
        slots.push_back(FullTconts - 1);
      end
      foreach (slots[index]) begin
        int alloc_id = slots[index];
        int grant = (alloc_id < 1000 ? 10 : uncapped[alloc_id]) + 1;
        expected.push_back(record(alloc_id, cursor, grant, 1, 0, onu % 4));
        cursor += grant;
      end
    end
    expect_value("water fill end", cursor, FullFrame);
  endfunction

  // The worked example of the specification at full size: 1,000 T-CONTs capped at 10 words and
  // 24 uncapped, all of weight 1, 256 bursts of 40 overhead words, a report every frame
  task automatic water_fill();
    olv_model model = new(FullTconts, FullOnus, FullFrame, 4, 4, 4, 8, 0);
    model_rec_t expected[$];
    int uncapped[int];
    int unsigned read_back[10];
    bit found;

    for (int profile = 0; profile < 4; profile++) push(model, 0, OpProfileSet, profile, 40);
    for (int onu = 0; onu < FullOnus; onu++) onu_set(model, 0, onu, onu % 4, 1);
    for (int alloc_id = 0; alloc_id < FullTconts; alloc_id++)
      tcont_set(model, 0, alloc_id, alloc_id % FullOnus, SourceReport, 0, 0, 0,
                alloc_id < 1000 ? 10 : 30000, 1);
    push(model, 0, OpParamSet, 1, 255);
    push(model, 0, OpCommit);
    model.strobe(0, OutcomeNone);
    expect_maps(model, "water fill map 1", no_records, no_records);

    // Map 2 from L = 0: E = 11,264 for 256 bursts and 1,024 DBRu words, so
    // Q = floor(256 * 27,616 / 1,024) = 6,904. A capped slot takes its 10
    // words with demand left and keeps 0, its deficit when the rounds began,
    // and gathers nothing more in round 2. An uncapped
    // slot takes 26 and keeps 248. Round 2 has R = 16,992, W = n = 24, E = 0
    // and Q = floor(256 * 17,016 / 24) = 181,504, so slots 1,000 to 1,022 take
    // 709 more and slot 1,023 is cut to the last 685 (deficit 6,392, turn
    // open). L = 188,408.
    for (int alloc_id = 1000; alloc_id < FullTconts; alloc_id++) uncapped[alloc_id] = 26 + 709;
    uncapped[FullTconts-1] = 26 + 685;
    water_records(uncapped, 0, expected);
    for (int alloc_id = 0; alloc_id < FullTconts; alloc_id++)
      model.status(0, alloc_id, 0, 1, 60000, 0, 1);
    model.strobe(1, OutcomeNormal);
    expect_maps(model, "water fill map 2", expected, no_records);
    expect_value("water fill rounds 2", model.rounds_run(), 2);
    expect_value("water fill quantum 2", model.quantum(), 6904);
    expect_value("water fill round 2 quantum 2", model.round_quantum(2), 181504);
    expect_value("water fill largest quantum 2", model.largest_quantum(), 181504);
    expect_value("water fill level 2", model.carried_level(), 188408);
    expect_value("water fill unfinished 2", model.round_unfinished(), 1);
    expect_value("water fill capped surplus 2", model.surplus_words(999), 10);
    expect_value("water fill uncapped surplus 2", model.surplus_words(1000), 735);
    expect_value("water fill resume 2", model.resume_pointer(), 1023);
    expect_value("water fill turn 2", model.resume_turn_open(), 1);
    model.read_tcont(1023, read_back, found);
    expect_value("water fill deficit 2", read_back[9], 6392);
    model.read_tcont(5, read_back, found);
    expect_value("water fill capped deficit 2", read_back[9], 0);

    // Map 3: at L = 188,408 a capped slot takes its maximum and adds 2,560 to
    // F, an uncapped one
    // its allowance of 188,656, and slot 1,023 at P with its turn open
    // 194,800, so F = 7,093,888 exceeds 256 * (R - E_L) = 7,069,696 by 24,192
    // with W_L = 24, and Q = 188,408 - 1,008 = 187,400. The finishing round
    // gives slot 1,023 24 words on its deficit and opens its burst. Round 1
    // gives 733 words to each uncapped slot with no fraction left and fills
    // the frame at slot N-1. L = 181,504 + 187,400.
    for (int alloc_id = 1000; alloc_id < FullTconts; alloc_id++) uncapped[alloc_id] = 733;
    uncapped[FullTconts-1] = 24 + 733;
    water_records(uncapped, 1, expected);
    for (int alloc_id = 0; alloc_id < FullTconts; alloc_id++)
      model.status(1, alloc_id, 1, 1, 60000, 0, 1);
    model.strobe(2, OutcomeNormal);
    expect_maps(model, "water fill map 3", expected, no_records);
    expect_value("water fill finishing 3", model.finishing_round(), 1);
    expect_value("water fill rounds 3", model.rounds_run(), 2);
    expect_value("water fill quantum 3", model.quantum(), 187400);
    expect_value("water fill level 3", model.carried_level(), 368904);
    expect_value("water fill unfinished 3", model.round_unfinished(), 0);
    expect_value("water fill resume 3", model.resume_pointer(), 0);
    expect_value("water fill turn 3", model.resume_turn_open(), 0);
    model.read_tcont(1023, read_back, found);
    expect_value("water fill deficit 3", read_back[9], 0);

    // Map 4: F = 2,560,000 + 24 * 368,904 exceeds 256 * (R - E_L) by
    // 4,344,000, so the step down gives Q = 368,904 - 181,000 = 187,904,
    // exactly 734 words for each uncapped slot in one round. From map 5 on F
    // meets the room and the quantum stays at L.
    for (int alloc_id = 1000; alloc_id < FullTconts; alloc_id++) uncapped[alloc_id] = 734;
    water_records(uncapped, 0, expected);
    for (int alloc_id = 0; alloc_id < FullTconts; alloc_id++)
      model.status(2, alloc_id, 2, 1, 60000, 0, 1);
    model.strobe(3, OutcomeNormal);
    expect_maps(model, "water fill map 4", expected, no_records);
    expect_value("water fill rounds 4", model.rounds_run(), 1);
    expect_value("water fill quantum 4", model.quantum(), 187904);
    expect_value("water fill level 4", model.carried_level(), 187904);
    model.read_tcont(1023, read_back, found);
    expect_value("water fill deficit 4", read_back[9], 0);
    model.read_tcont(5, read_back, found);
    expect_value("water fill capped deficit 4", read_back[9], 0);
    for (int alloc_id = 0; alloc_id < FullTconts; alloc_id++)
      model.status(3, alloc_id, 3, 1, 60000, 0, 1);
    model.strobe(4, OutcomeNormal);
    expect_maps(model, "water fill map 5", expected, no_records);
    expect_value("water fill quantum 5", model.quantum(), 187904);
    expect_value("water fill level 5", model.carried_level(), 187904);
  endtask

  // Maps lost at the deadline and to an early strobe, small configuration
  task automatic map_loss();
    olv_model model = new(SmallTconts, SmallOnus, SmallFrame, 4, 4, 4, 8, 0);

    onu_set(model, 9, 0, 0, 1);
    tcont_set(model, 9, 2, 0, SourceReport, 0, 0, 'h3280, 1000, 1);
    push(model, 9, OpParamSet, 2, 1000);
    push(model, 9, OpCommit);

    // Map 11: no demand, the assured fraction keeps 0.5
    model.strobe(10, OutcomeNone);
    expect_maps(model, "loss map 11", no_records, no_records);
    model.status(10, 2, 10, 1, 500, 0, 1);

    // Map 12: demand 500, assured 0.5 + 50.5 = 51 words, the rest in round 1
    model.strobe(11, OutcomeNormal);
    expect_maps(model, "loss map 12", '{record(2, 0, 501, 1, 0, 0)}, no_records);
    expect_value("loss guaranteed 12", model.guaranteed_words(2), 51);
    model.status(11, 2, 11, 1, 800, 0, 1);

    // Map 13: demand 800 - 500 = 300, assured 50, fraction 0.5 again
    model.strobe(12, OutcomeNormal);
    expect_maps(model, "loss map 13", '{record(2, 0, 301, 1, 0, 0)}, no_records);
    expect_value("loss guaranteed 13", model.guaranteed_words(2), 50);
    model.status(12, 2, 12, 1, 900, 0, 1);

    // Map 13 was aborted at the deadline in its fixed sweep: no MAP_LOST,
    // and the assured sweep never ran, so its fraction is back to 0.
    // Map 14: h0 = 0, demand 900, assured 0 + 50.5 = 50 words.
    model.strobe(13, OutcomeNone, 2000, 0);
    expect_value("loss deadline misses", model.counter(CntDeadlineMiss), 1);
    expect_value("loss maps lost", model.counter(CntMapLost), 0);
    expect_value("loss predictable 14", model.predictable, 1);
    expect_maps(model, "loss map 14", '{record(2, 0, 901, 1, 0, 0)}, no_records);
    expect_value("loss guaranteed 14", model.guaranteed_words(2), 50);

    // A strobe in cycle 300 abandons map 14. Its fixed sweep may not have
    // reached the record of frame 12, which would then count as late in
    // the pass of frame 15. From here the maps are bound by the invariants.
    model.strobe(14, OutcomeNone, 300, 0);
    expect_value("loss maps lost 15", model.counter(CntMapLost), 1);
    expect_value("loss deadline misses 15", model.counter(CntDeadlineMiss), 1);
    expect_value("loss predictable 15", model.predictable, 0);
    model.strobe(15, OutcomeNormal);
    expect_value("loss late 16", model.counter(CntDropLate), 0);
    expect_value("loss late slack 16", model.counter_slack(CntDropLate), 1);
    expect_value("loss shortfall slack 16", model.counter_slack(CntShortfall), 65535);

    // A fallback map being built when the strobe came is lost too
    model.strobe(16, OutcomeNone, 3000, 1);
    expect_value("loss maps lost 17", model.counter(CntMapLost), 2);
    expect_value("loss deadline misses 17", model.counter(CntDeadlineMiss), 2);
  endtask

  // A PLOAM_REQ in a strobe's cycle sees the table before that strobe,
  // small configuration
  task automatic ploam_strobe();
    olv_model model = new(SmallTconts, SmallOnus, SmallFrame, 4, 4, 4, 8, 0);

    onu_set(model, 29, 0, 0, 1);
    tcont_set(model, 29, 1, 0, SourceFixed, 0, rate(5), 0, 5, 0);

    // ONUs 1 to 7 keep their requests: each is active with a T-CONT whose fixed rate of 1/256
    // word can open a burst but gives its first word only after 256 frames
    for (int onu = 1; onu < 8; onu++) begin
      onu_set(model, 29, onu, 0, 1);
      tcont_set(model, 29, 8 + onu, onu, SourceFixed, 0, 1, 0, 1, 0);
    end
    push(model, 29, OpCommit);
    model.strobe(30, OutcomeNone);
    expect_maps(model, "ploam map 31", '{record(1, 0, 5, 0, 0, 0)}, '{record(1, 0, 5, 0, 0, 0)});
    for (int onu = 0; onu < 8; onu++)
      expect_value($sformatf("ploam ONU %0d", onu), model.ploam_req(30, onu), 0);
    expect_value("ploam full", model.ploam_req(30, 8), 1);

    // Map 32 carries the PLOAMu of ONU 0, so the next strobe retires it
    model.strobe(31, OutcomeNormal);
    expect_maps(model, "ploam map 32", '{record(1, 12, 5, 0, 1, 0)}, '{record(1, 12, 5, 0, 1, 0)});
    model.strobe(32, OutcomeNormal);
    expect_maps(model, "ploam map 33", '{record(1, 0, 5, 0, 0, 0)}, '{record(1, 0, 5, 0, 0, 0)});

    // In the strobe's cycle the table was still full, and ONU 0 still had
    // its request. A cycle later ONU 0's new request fills it again.
    expect_value("ploam full at the strobe", model.ploam_req(32, 8, 1), 1);
    expect_value("ploam merged at the strobe", model.ploam_req(32, 0, 1), 0);
    expect_value("ploam full after the strobe", model.ploam_req(32, 9), 1);

    // Map 34: the request written in the strobe's cycle is charged
    model.strobe(33, OutcomeNormal);
    expect_maps(model, "ploam map 34", '{record(1, 12, 5, 0, 1, 0)}, '{record(1, 12, 5, 0, 1, 0)});
  endtask

  // Table limits, small configuration
  task automatic tables();
    olv_model model = new(SmallTconts, SmallOnus, SmallFrame, 4, 4, 4, 8, 0);
    model.strobe(0, OutcomeNone);
    for (int onu = 0; onu < 8; onu++)
      expect_value($sformatf("PLOAMu ONU %0d", onu), model.ploam_req(0, onu), 0);
    expect_value("PLOAMu table full", model.ploam_req(0, 8), 1);
    expect_value("PLOAMu merged", model.ploam_req(0, 3), 0);
    expect_value("PLOAMu ONU 16", model.ploam_req(0, 16), 1);
    for (int window = 0; window < 4; window++)
      expect_value($sformatf("quiet window %0d", window), model.quiet(0, 2, 1, 0), QuietAccepted);
    expect_value("quiet table full", model.quiet(0, 2, 1, 1), QuietTableFull);

    // Windows of frame 2 are held until strobe 2
    model.strobe(1, OutcomeNormal);
    expect_value("quiet still full", model.quiet(1, 2, 1, 0), QuietTableFull);
    model.strobe(2, OutcomeNormal);
    expect_value("quiet free again", model.quiet(2, 2, 1, 0), QuietAccepted);
    expect_value("quiet rejects", model.counter(CntQuietReject), 2);
  endtask

  // The checks must flag broken maps
  task automatic broken_maps();
    model_fact_t facts[int];
    int overhead[] = '{10, 0, 0, 0};
    int demand[int];
    int maximum[int];
    model_rec_t good[$];
    model_rec_t broken[$];
    facts[1] = '{alloc_id: 1, onu: 0, report: 1, demand: 100, max_words: 200, guaranteed: 40};
    facts[2] = '{alloc_id: 2, onu: 0, report: 0, demand: 30, max_words: 30, guaranteed: 30};
    facts[3] = '{alloc_id: 3, onu: 1, report: 0, demand: 50, max_words: 50, guaranteed: 0};
    good = '{record(1, 10, 41, 1, 0, 0), record(2, 51, 30, 0, 0, 0), record(3, 91, 50, 0, 0, 0)};
    checks++;
    if (!check_map(good, 200, 0, overhead, facts, 16, 0, 1, "good map")) fail("good map refused");

    for (int variant = 0; variant < 9; variant++) begin
      broken = good;
      case (variant)
        0: broken[2].grant = 101;
        1: broken[1].start = 50;
        2: broken[0].start = 5;
        3: broken = '{good[0], good[2], good[1]};
        4: broken[0].grant = 101;
        5: broken[2].start = 85;
        6: broken[1].dbru = 1;
        7: broken[2].alloc_id = 4;
        default: begin
          broken[0].grant = 50;
          broken[1].start = 60;
          broken[2].start = 100;
        end
      endcase
      checks += 2;
      if (check_map(
              broken,
              200,
              0,
              overhead,
              facts,
              16,
              variant == 8,
              1,
              $sformatf(
                  "broken map %0d", variant)
          ))
        fail($sformatf("broken map %0d passed the invariant checks", variant));
      if (compare(good, broken, $sformatf("broken map %0d", variant)))
        fail($sformatf("broken map %0d compared equal", variant));
    end

    // The minimum grant holds on the record: 15 surplus words on 5 guaranteed make a record of
    // 20, which passes, and 5 on 5 make one of 10, which does not
    facts[4] = '{alloc_id: 4, onu: 2, report: 0, demand: 100, max_words: 100, guaranteed: 5};
    broken   = good;
    broken.push_back(record(4, 151, 20, 0, 0, 0));
    checks += 2;
    if (!check_map(broken, 200, 0, overhead, facts, 16, 0, 1, "record of 20"))
      fail("a record of 20 words with 15 of surplus was refused");
    broken[3].grant = 10;
    if (check_map(broken, 200, 0, overhead, facts, 16, 0, 1, "record of 10"))
      fail("a record of 10 words with 5 of surplus passed the minimum grant");
    facts.delete(4);

    // Facts that are not exact leave only the maximum as a bound
    broken = good;
    broken[0].grant = 50;
    broken[1].start = 60;
    broken[2].start = 100;
    checks++;
    if (!check_map(broken, 200, 0, overhead, facts, 16, 1, 0, "inexact facts"))
      fail("inexact facts still bound the surplus");
    broken[2].grant = 51;
    checks++;
    if (check_map(broken, 200, 0, overhead, facts, 16, 1, 0, "inexact facts, maximum"))
      fail("inexact facts no longer bound the maximum");

    // The call with demand and maximum takes the rest from the latest facts
    olv_model_pkg::latest_facts = facts;
    olv_model_pkg::latest_facts_exact = 1;
    foreach (facts[alloc_id]) begin
      demand[alloc_id]  = facts[alloc_id].demand;
      maximum[alloc_id] = facts[alloc_id].max_words;
    end
    checks += 2;
    if (!check_invariants(good, 200, 0, overhead, demand, maximum, 16, 0, "good map, facts"))
      fail("good map refused with the latest facts");
    demand[3] = 49;
    if (check_invariants(good, 200, 0, overhead, demand, maximum, 16, 0, "demand 49"))
      fail("the demand given is not used");
  endtask

  initial begin
    checks   = 0;
    failures = 0;
    report_tcont();
    burst_order();
    quiet_shortfall();
    commands();
    monitor();
    weighted_surplus();
    second_round();
    minimum_grant();
    raised_record();
    whole_demand_debt();
    last_round_floor();
    reserve_cut();
    cut_turn();
    water_fill();
    map_loss();
    ploam_strobe();
    hints();
    tables();
    broken_maps();
    $display("%0d checks, %0d failed", checks, failures);
    if (failures == 0 && checks > 0) $display("PASS");
    else $error("FAIL");
    $finish;
  end

endmodule
