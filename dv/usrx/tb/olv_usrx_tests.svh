// Tests of the upstream burst receiver, selected by +TEST=name

usrx_plan plans[$];

function automatic int random_onu();
  return $urandom_range(3, 0) == 0 ? $urandom_range(1023, 0) :
      $urandom_range(TbConfig.num_onu - 1, 0);
endfunction

function automatic usrx_plan add(usrx_plan plan, bit seal = 1);
  if (seal) env.builder.seal(plan);
  plans.push_back(plan);
  return plan;
endfunction

function automatic usrx_plan add_random(bit fec, int data_words, int max_allocs = 4);
  return add(env.builder.random_burst(random_onu(), fec, data_words, max_allocs));
endfunction

// One allocation with a DBRu word and room for a few frames
function automatic usrx_plan simple_burst(bit fec, int grant = 40, bit ploam = 0, bit dbru = 1);
  return env.builder.burst(random_onu(), fec, ploam, '{grant}, '{dbru});
endfunction

task automatic run_and_check();
  env.run(plans);
  plans.delete();
  env.drain();
  env.check_registers();
endtask

function automatic void figure(string name, string value);
  $display("FIGURE %s %s %s", env.test_name, name, value);
endfunction

// ---------------------------------------------------------------------------
// Clean bursts
// ---------------------------------------------------------------------------

task automatic test_clean(bit fec);
  for (int i = 0; i < 30; i++) void'(add_random(fec, $urandom_range(200, 3)));
  for (int i = 0; i < 4; i++) void'(add_random(fec, $urandom_range(800, 300)));
  run_and_check();
endtask

// ---------------------------------------------------------------------------
// Schedule faults
// ---------------------------------------------------------------------------

task automatic test_lost();
  usrx_plan plan;
  for (int i = 0; i < 24; i++) begin
    plan = add_random(i % 2, $urandom_range(150, 3));
    if (i % 3 == 1) plan.kind = EventLost;
  end
  void'(add_random(1, 60));
  run_and_check();
endtask

task automatic test_missed();
  usrx_plan plan;
  for (int i = 0; i < 24; i++) begin
    plan = add_random(i % 2, $urandom_range(150, 3));
    if (i % 4 == 1 || i % 4 == 2) plan.kind = EventNone;
  end
  void'(add_random(1, 60));
  run_and_check();
endtask

// Undescribed starts and lost events, descriptors after their event, and a last descriptor
// pushed in the very cycle of its start
task automatic test_undescribed();
  usrx_plan plan;
  for (int i = 0; i < 20; i++) begin
    case (i % 5)
      1: void'(add(env.builder.undescribed($urandom_range(90, 1)), 0));
      2: begin
        plan = add(env.builder.undescribed(0), 0);
        plan.kind = EventLost;
      end
      3: begin
        plan = add_random(1, $urandom_range(120, 3));
        plan.late = 1;
      end
      default: void'(add_random(i % 2, $urandom_range(120, 3)));
    endcase
  end
  void'(add_random(1, 40));
  env.run(plans);
  plans.delete();

  same_cycle_push();
  void'(add_random(0, 30));
  run_and_check();
endtask

task automatic same_cycle_push();
  usrx_plan plan = env.builder.sealed_burst(random_onu(), 0, 0, '{8, 5}, '{1, 0});
  env.wait_cycles(20);
  env.push_desc(plan.desc[0]);
  @(posedge clk);
  vif.desc_valid <= 1;
  vif.desc <= plan.desc[1];
  vif.phy_valid <= 1;
  vif.phy_start <= 1;
  vif.phy_data <= plan.line[0];
  vif.phy_frame <= plan.frame;
  vif.phy_start_time <= plan.start_time;
  @(posedge clk);
  env.check(vif.desc_ready, "last descriptor not taken in the cycle of its start");
  vif.desc_valid <= 0;
  vif.phy_start  <= 0;
  for (int w = 1; w < plan.line.size(); w++) begin
    vif.phy_data <= plan.line[w];
    @(posedge clk);
  end
  vif.phy_valid <= 0;
endtask

// Bursts cut at many points, with and without FEC
task automatic test_truncated();
  usrx_plan plan;
  int points[$];
  for (int i = 0; i < 28; i++) begin
    bit fec = i % 2;
    plan = env.builder.burst(random_onu(), fec, i % 4 < 2, '{20, 50, 0, 30}, '{1, 1, 1, 0});
    env.builder.seal(plan);
    points = '{1, 2, 5, 14, 15, 16, 20, 40, 54, 55, 62, 63, 80, plan.line.size() - 1};
    plan.send_words = points[i%points.size()] + (i >= points.size() ? $urandom_range(3, 0) : 0);
    plan.hole_percent = (i % 5 == 0) ? 20 : 0;
    plans.push_back(plan);

    // The cut comes from a start, a lost event or an undescribed start
    case (i % 3)
      1: begin
        plan = add(env.builder.undescribed(0), 0);
        plan.kind = EventLost;
      end
      2: void'(add(env.builder.undescribed($urandom_range(20, 1)), 0));
      default: ;
    endcase
    void'(add_random(1, $urandom_range(60, 3)));
  end
  run_and_check();
endtask

task automatic test_overlong();
  usrx_plan plan;
  for (int i = 0; i < 16; i++) begin
    plan = add_random(i % 2, $urandom_range(100, 3));
    plan.extra_words = (i % 3 == 0) ? 0 : $urandom_range(40, 1);
  end
  plans[0].gap = 10;
  run_and_check();
  wait_excess_before_start();
endtask

// Words before the first start after reset are excess too
task automatic wait_excess_before_start();
  usrx_plan plan;
  env.reset();
  repeat (7) begin
    vif.phy_valid <= 1;
    vif.phy_data  <= $urandom();
    @(posedge clk);
  end
  vif.phy_valid <= 0;
  void'(add_random(1, 30));
  run_and_check();
endtask

// ---------------------------------------------------------------------------
// Content faults
// ---------------------------------------------------------------------------

task automatic test_fs_hec();
  usrx_plan plan;
  for (int i = 0; i < 24; i++) begin
    plan = env.builder.random_burst(random_onu(), i % 2, $urandom_range(120, 3));
    env.builder.flip_fs_header(plan, i % 4);
    void'(add(plan));
  end
  void'(add_random(0, 20));
  run_and_check();
endtask

task automatic test_onu_mismatch();
  usrx_plan plan;
  for (int i = 0; i < 16; i++) begin
    plan = env.builder.random_burst(random_onu(), i % 2, $urandom_range(120, 3));
    if (i % 2 == 0) env.builder.wrong_onu(plan);
    if (i % 4 == 0) env.builder.flip_fs_header(plan, 1);
    void'(add(plan));
    if (i % 8 == 0) plans[$].send_words = 5;
  end
  void'(add_random(0, 20));
  run_and_check();
endtask

task automatic test_dbru_crc();
  usrx_plan plan;
  for (int i = 0; i < 16; i++) begin
    plan = env.builder.burst(random_onu(), i % 2, 0, '{1, 6, 12, 0}, '{1, 1, 1, 1});
    foreach (plan.dbru_positions[j]) if ($urandom_range(1, 0)) env.builder.bad_crc(plan, j);
    void'(add(plan));
  end
  run_and_check();
endtask

task automatic test_bip();
  usrx_plan plan;
  for (int i = 0; i < 12; i++) begin
    plan = env.builder.random_burst(random_onu(), i % 2, $urandom_range(120, 3));
    env.builder.seal(plan, i % 3 == 0 ? '0 : $urandom());
    plans.push_back(plan);
  end
  run_and_check();
endtask

// Codewords at 16 symbol errors and beyond, scattered and clustered, data and parity
task automatic test_cw_failed();
  usrx_plan plan;
  for (int i = 0; i < 14; i++) begin
    plan = env.builder.random_burst(random_onu(), 1, $urandom_range(300, 40));
    env.builder.seal(plan);
    for (int c = 0; c < env.builder.codewords(plan); c++)
    env.builder.symbol_errors(plan, c, (c + i) % 3 == 0 ? 16 : $urandom_range(30, 17), i % 3,
                              i % 2);
    plans.push_back(plan);
  end
  run_and_check();
endtask

task automatic test_xgem_hec();
  usrx_plan plan;
  for (int i = 0; i < 20; i++) begin
    plan = env.builder.random_burst(random_onu(), i % 2, $urandom_range(200, 20));
    foreach (plan.header_positions[j])
    if ($urandom_range(2, 0) == 0) env.builder.flip_xgem_header(plan, j, $urandom_range(3, 1));
    void'(add(plan));
  end
  run_and_check();
endtask

task automatic test_pli_overrun();
  usrx_plan plan;
  for (int i = 0; i < 12; i++) begin
    plan = env.builder.random_burst(random_onu(), i % 2, $urandom_range(200, 20));
    if (plan.header_positions.size() > 0)
      env.builder.overrun_pli(plan, $urandom_range(plan.header_positions.size() - 1, 0));
    void'(add(plan));
  end
  run_and_check();
endtask

// Allocations of 0 to 4 words, and remainders of 0 and 1 word after the frames
task automatic test_short_remainder();
  usrx_plan plan;
  env.builder.fill_percent = 0;
  for (int i = 0; i < 20; i++) begin
    plan = env.builder.burst(
        random_onu(),
        i % 2,
        0,
        '{0, 1, 2, 3, 4, $urandom_range(30, 5)},
        '{i % 2, 1, 0, 1, 0, i % 3 == 0}
    );
    void'(add(plan));
  end

  // Bursts of a header and a trailer only
  void'(add(env.builder.burst(random_onu(), 1, 0, '{0}, '{1})));
  void'(add(env.builder.burst(random_onu(), 0, 0, '{0, 0}, '{0, 1})));
  void'(add(env.builder.burst(random_onu(), 1, 1, '{0}, '{0})));
  void'(add_random(1, 20));
  run_and_check();
endtask

task automatic test_idle_frames();
  usrx_plan plan;
  env.builder.idle_percent = 50;
  env.builder.pli_zero_percent = 30;
  for (int i = 0; i < 12; i++) void'(add_random(i % 2, $urandom_range(200, 20)));
  run_and_check();

  // Another idle Port-ID; frames on 0xFFFF are then ordinary
  env.reg_write(RegIdlePort, 32'h0000_1234);
  env.builder.idle_port = 16'h1234;
  for (int i = 0; i < 8; i++) begin
    plan = env.builder.random_burst(random_onu(), i % 2, $urandom_range(200, 20));
    if (plan.header_positions.size() > 0) begin
      logic [63:0] header;
      int word = plan.header_positions[0];
      header = env.builder.xgem_header(4, 16'hffff);
      header = {plan.data[word][31:18], header[49:0]};
      header = hec_encode(header, XgemHeaderW);
      plan.data[word] = header[63:32];
      plan.data[word+1] = header[31:0];
    end
    void'(add(plan));
  end
  run_and_check();
endtask

// PLOAMu messages cut before their first word, inside and just after their twelfth
task automatic test_ploam_cut();
  usrx_plan plan;
  int points[4] = '{1, 2, 7, 13};
  for (int i = 0; i < 8; i++) begin
    plan = add(env.builder.burst(random_onu(), i / 4, 1, '{4}, '{1}));
    plan.send_words = points[i%4];
    void'(add(env.builder.burst(random_onu(), 0, 0, '{4}, '{1})));
  end
  run_and_check();
endtask

// ---------------------------------------------------------------------------
// Queues
// ---------------------------------------------------------------------------

task automatic test_ploam_full();
  usrx_plan plan;
  env.ready_percent = 0;
  for (int i = 0; i < 12; i++) void'(add(env.builder.burst(random_onu(), i % 2, 1, '{4}, '{1})));
  env.run(plans);
  plans.delete();
  env.wait_cycles(400);
  env.ready_percent = 100;
  env.wait_cycles(200);

  env.ready_percent = 15;
  for (int i = 0; i < 30; i++) begin
    plan = add(env.builder.burst(random_onu(), i % 2, 1, '{$urandom_range(8, 0)}, '{1}));
    plan.gap = $urandom_range(20, MinStartGap);
  end
  run_and_check();
  env.check(env.ploam_dropped_seen > 0, "no PLOAMu message was dropped");
endtask

// Descriptors pushed far ahead of a line that starts late
task automatic test_desc_full();
  env.strict_queue_limits = 1;
  for (int i = 0; i < 3 * TbConfig.burst_depth; i++) begin
    void'(add(env.builder.burst(random_onu(), i % 2, 0, '{3, 2, 4, 1, 2}, '{1, 0, 1, 0, 1})));
  end
  plans[0].gap = 600;
  fork
    env.run(plans);
    begin
      int low = 0;
      env.wait_cycles(400);
      repeat (100) begin
        @(posedge clk);
        if (!vif.desc_ready && vif.desc_valid) low++;
      end
      env.check(low == 100, $sformatf("desc_ready high %0d times with the queue full", 100 - low));
    end
  join
  plans.delete();
  env.drain();
  env.check_registers();
endtask

// ---------------------------------------------------------------------------
// Bursts of more allocations than the descriptor queue holds
// ---------------------------------------------------------------------------

localparam int QueueHangLimit = 20_000;

// A burst of desc_depth + extra allocations of 0 to 2 words. Its event comes delay cycles after
// the descriptor that fills the queue is taken, without waiting for the rest.
function automatic usrx_plan long_burst(int onu, bit fec, bit ploam, bit dbru_on, int extra,
                                        int delay);
  int grants[$];
  bit dbru[$];
  usrx_plan plan;
  repeat (TbConfig.desc_depth + extra) begin
    grants.push_back($urandom_range(2, 0));
    dbru.push_back(dbru_on && $urandom_range(1, 0));
  end
  plan = add(env.builder.burst(onu, fec, ploam, grants, dbru));
  plan.start_after = TbConfig.desc_depth;
  plan.start_delay = delay;
  return plan;
endfunction

// A descriptor offered and never taken ends the test, which would otherwise sit out the watchdog
task automatic watch_descriptor_queue();
  int low = 0;
  forever begin
    @(posedge clk);
    low = (vif.desc_valid && !vif.desc_ready) ? low + 1 : 0;
    if (low == QueueHangLimit) begin
      env.error($sformatf(
                "descriptor offered for %0d cycles and not taken, %0d bursts reported",
                QueueHangLimit,
                env.report_log.size()
                ));
      env.finish();
      $finish;
    end
  end
endtask

// Every burst of the list was received and reported with outcome ok
function automatic void check_received(usrx_plan expected[$]);
  int found;
  foreach (expected[i]) begin
    found = 0;
    foreach (env.report_log[j])
    if (env.report_log[j].frame == expected[i].frame &&
        env.report_log[j].start_time == expected[i].start_time &&
        env.report_log[j].outcome == OutcomeOk)
      found++;
    env.check(found == 1, $sformatf(
              "burst of frame %0d time %0d reported ok %0d times",
              expected[i].frame,
              expected[i].start_time,
              found
              ));
  end
endfunction

task automatic run_long_bursts(usrx_plan ordinary[$]);
  fork
    begin
      fork
        watch_descriptor_queue();
      join_none
      run_and_check();
      disable fork;
    end
  join
  check_received(ordinary);
endtask

// One ordinary burst, a burst of desc_depth + 8 allocations, then six ordinary bursts, one of
// which has exactly desc_depth allocations
task automatic test_long_burst(bit fec);
  usrx_plan ordinary[$];
  int grants[$];
  bit dbru[$];
  env.strict_queue_limits = 1;
  void'(add_random(fec, $urandom_range(120, 20)));
  void'(long_burst(9, fec, fec, fec, 8, 50));
  for (int i = 0; i < 6; i++) begin
    if (i == 3) begin
      repeat (TbConfig.desc_depth) begin
        grants.push_back($urandom_range(4, 0));
        dbru.push_back($urandom_range(1, 0));
      end
      ordinary.push_back(add(env.builder.burst(random_onu(), i % 2, 0, grants, dbru)));
    end else begin
      ordinary.push_back(add_random(i % 2, $urandom_range(200, 3)));
    end
  end
  run_long_bursts(ordinary);
  env.check(env.model.counters[CntLongBursts] == 1 && env.model.counters[CntUndescribed] == 1,
            "long burst: not dropped once with its start undescribed in the model");
endtask

// Long bursts of every shape among ordinary traffic; some of them get a lost event
task automatic test_long_burst_random(int bursts);
  usrx_plan plan;
  usrx_plan ordinary[$];
  int allocs, extra;
  int long_count = 0;
  logic [2:0] flags;
  env.strict_queue_limits = 1;
  env.desc_gap_max = 2;
  env.ready_percent = 70;
  for (int i = 0; i < bursts; i++) begin
    if (i >= 3 && $urandom_range(7, 0) == 0) begin
      // Lengths and event times in turn, so that every class comes up
      case (long_count % 3)
        0: extra = 1;
        1: extra = $urandom_range(TbConfig.desc_depth, 2);
        default: extra = $urandom_range(2 * TbConfig.desc_depth, TbConfig.desc_depth + 1);
      endcase
      flags = $urandom_range(7, 0);
      plan  = long_burst(random_onu(), flags[0], flags[1], flags[2], extra, 1);
      case ((long_count / 3) % 3)
        0: begin
          plan.start_after = $urandom_range(TbConfig.desc_depth - 1, 1);
          plan.start_delay = $urandom_range(3, 1);
        end
        1: plan.start_delay = $urandom_range(10, 1);
        default: plan.start_delay = $urandom_range(200, 100);
      endcase
      if ($urandom_range(3, 0) == 0) plan.kind = EventLost;
      long_count++;
    end else begin
      allocs = $urandom_range(TbConfig.desc_depth, 1);
      plan   = add_random($urandom_range(1, 0), $urandom_range(300, allocs + 2), allocs);
      ordinary.push_back(plan);
    end
    plan.gap = $urandom_range(40, MinStartGap);
  end
  run_long_bursts(ordinary);
  figure("bursts", $sformatf("%0d ordinary and %0d long", ordinary.size(), long_count));
  figure("long_events", $sformatf(
         "%0d before the drop, %0d before the last descriptor, %0d after it, %0d lost",
         env.long_orders[LongEventBeforeDrop],
         env.long_orders[LongEventBeforeLast],
         env.long_orders[LongEventAfterLast],
         env.long_lost
         ));
  env.check(env.model.counters[CntLongBursts] == long_count, $sformatf(
            "long bursts: %0d dropped in the model, %0d planned",
            env.model.counters[CntLongBursts],
            long_count
            ));
endtask

// ---------------------------------------------------------------------------
// Design-review cases
// ---------------------------------------------------------------------------

function automatic usrx_plan full_codeword_burst(int codewords);
  int grant = codewords * DataPerCw - 2;
  return env.builder.burst(random_onu(), 1, 0, '{grant}, '{1});
endfunction

task automatic line_rate_figures(longint cycles_start, longint words_start, bit stalls_allowed = 0);
  longint cycles = env.last_word_cycle - cycles_start;
  longint words = env.words_sent - words_start;
  int high_water = buffer_high_water();
  logic [ApbDataW-1:0] corrected, failed;
  env.reg_read(RegCounter + 4 * CntCwCorrected, corrected);
  env.reg_read(RegCounter + 4 * CntCwFailed, failed);
  figure(
      "line_rate", $sformatf(
      "%0d words in %0d cycles (%0.3f words a cycle)", words, cycles, real'(words) / real'(cycles)
      ));
  figure("line_stalls", $sformatf("%0d max %0d", env.stalls, env.max_stall));
  figure("cw_corrected", $sformatf("%0d, model %0d", corrected, env.model.cw_corrected_total));
  figure("cw_failed", $sformatf("%0d, model %0d", failed, env.model.cw_failed_total));
  figure("buffer_high_water", $sformatf("%0d of %0d", high_water, TbConfig.buf_depth));
  env.check(corrected == env.model.cw_corrected_total && failed == env.model.cw_failed_total,
            "corrected or failed codewords differ from the model");
  env.check(high_water <= TbConfig.buf_depth, "delay buffer high-water mark above its depth");
  if (!stalls_allowed)
    env.check(env.stalls == 0, "line rate not sustained: the line waited for descriptors");
endtask

// At least 3,500 words of full codewords, each with 16 symbol errors
task automatic test_review_u1();
  usrx_plan plan;
  longint   corrected_before;
  env.stall_is_error = 1;
  for (int i = 0; i < 3; i++) begin
    plan = full_codeword_burst(57);
    env.builder.seal(plan);
    for (int c = 0; c < 57; c++) env.builder.symbol_errors(plan, c, 16, 0, c % 2);
    plan.gap = i == 0 ? 80 : MinStartGap;
    plans.push_back(plan);
  end
  env.check(plans[0].line.size() >= 3500, "review u1 burst shorter than 3,500 words");
  run_and_check();

  // Nothing lost: every codeword decoded and corrected
  env.check(
      env.model.counters[CntCodewords] == 171 && env.model.counters[CntCwCorrected] == 171 &&
            env.model.counters[CntSymbols] == 171 * 16,
      "review u1 codeword totals");
  line_rate_figures(env.first_word_cycle, 0);
endtask

// Errors early in the data of one codeword and late in the parity of the next, then random
task automatic test_review_u2();
  usrx_plan plan;
  env.stall_is_error = 1;
  for (int i = 0; i < 6; i++) begin
    plan = full_codeword_burst(8 + i);
    env.builder.seal(plan);
    for (int c = 0; c < env.builder.codewords(plan); c++)
    env.builder.symbol_errors(plan, c, 16, c % 2 ? 2 : 1, 0);
    plan.gap = i == 0 ? 80 : MinStartGap;
    plans.push_back(plan);
  end
  for (int i = 0; i < 30; i++) begin
    plan = env.builder.random_burst(random_onu(), 1, $urandom_range(400, 3));
    env.builder.seal(plan);
    for (int c = 0; c < env.builder.codewords(plan); c++)
    env.builder.symbol_errors(plan, c, $urandom_range(9, 0) == 0 ? $urandom_range(40, 17
                              ) : $urandom_range(16, 1), $urandom_range(2, 0), $urandom_range(1, 0
                              ));
    plan.gap = MinStartGap;
    plans.push_back(plan);
  end
  run_and_check();
  line_rate_figures(env.first_word_cycle, 0);
endtask

// Reset in mid-burst with later bursts pushed, a full queue, a lost pulse that never came and a
// frame-number wrap
task automatic test_review_u3();
  usrx_plan plan;
  env.strict_queue_limits = 1;
  env.builder.frame = 16'hfffd;
  for (int i = 0; i < 8; i++) void'(add_random(1, $urandom_range(300, 100)));
  plans[0].gap = 40;
  reset_during(2, 37);

  // Full descriptor queue across the wrap, then a burst whose lost pulse never comes
  env.builder.frame = 16'hfffe;
  env.builder.new_frame_percent = 100;
  for (int i = 0; i < 2 * TbConfig.burst_depth + 4; i++)
    void'(add(env.builder.burst(random_onu(), 1, i == 0, '{2, 3}, '{1, 1})));
  plans[0].gap = 400;
  plans[3].kind = EventNone;
  plans[plans.size()-3].kind = EventNone;
  run_and_check();
  env.check(env.model.counters[CntMissed] == 2, "review u3: two missed bursts");
  env.check(env.builder.frame < 16'h0100, "review u3: frame numbers did not wrap");
endtask

// A full codeword with a 9-word last codeword, then 16 and more minimum bursts 6 cycles apart
task automatic test_review_u4();
  usrx_plan plan;
  env.stall_is_error = 1;
  plan = env.builder.burst(random_onu(), 1, 0, '{53}, '{1});
  env.builder.seal(plan);
  env.check(plan.line.size() == LineWordsPerCw + 9, "review u4 first burst shape");
  env.builder.symbol_errors(plan, 0, 16, 0, 0);
  env.builder.symbol_errors(plan, 1, 16, 0, 0);
  plan.gap = 80;
  plans.push_back(plan);
  for (int i = 0; i < 24; i++) begin
    plan = env.builder.burst(random_onu(), 1, 0, '{1}, '{i % 2});
    env.builder.seal(plan);
    env.builder.symbol_errors(plan, 0, i % 4 == 3 ? 17 : 16, 0, i % 2);
    env.check(plan.line.size() == 11, "review u4 minimum burst shape");
    plan.gap = MinStartGap;
    plans.push_back(plan);
  end
  run_and_check();
  line_rate_figures(env.first_word_cycle, 0);
endtask

function automatic int codeword_data_words(usrx_plan plan, int codeword);
  int remaining = plan.data.size() - codeword * DataPerCw;
  return remaining > DataPerCw ? DataPerCw : remaining;
endfunction

// Adds poly * x^lowest_degree to one codeword on the line
function automatic void add_error_poly(usrx_plan plan, int codeword, sym_t poly[$],
                                       int lowest_degree);
  int first_word = codeword * LineWordsPerCw;
  int symbols = 4 * (codeword_data_words(plan, codeword) + ParityPerCw);
  int index;
  foreach (poly[k]) begin
    index = symbols - 1 - (lowest_degree + k);
    plan.line[first_word+index/4][8*(3-index%4)+:8] ^= poly[k];
  end
endfunction

function automatic word_q_t line_codeword(usrx_plan plan, int codeword);
  int first_word = codeword * LineWordsPerCw;
  int words = codeword_data_words(plan, codeword) + ParityPerCw;
  return plan.line[first_word:first_word+words-1];
endfunction

// One full codeword: frames at words 1 to 20 and 21 to 52, so the error lands in the second
// frame's payload and leaves both headers intact
function automatic usrx_plan two_frame_codeword();
  usrx_plan plan = env.builder.burst(random_onu(), 1, 0, '{52}, '{0});
  logic [63:0] header;
  int lengths[2] = '{20, 32};
  plan.data = plan.data[0:0];
  plan.header_positions.delete();
  plan.header_limits.delete();
  foreach (lengths[f]) begin
    header = env.builder.xgem_header(4 * (lengths[f] - HeaderWords), env.builder.random_port());
    plan.header_positions.push_back(plan.data.size());
    plan.header_limits.push_back(1 + 52);
    plan.data.push_back(header[63:32]);
    plan.data.push_back(header[31:0]);
    repeat (lengths[f] - HeaderWords) plan.data.push_back($urandom());
  end
  env.builder.seal(plan);
  return plan;
endfunction

// A received word with syndromes 1, 0, ..., 0 is 32 symbols from every codeword and must fail;
// then sparse syndromes against the reference decoder
task automatic test_review_nocodeword();
  usrx_plan plan;
  sym_t lone[$] = lone_syndrome_error();
  sym_t syndromes[$], target[$], received[$];
  logic [WordW-1:0] words[$];
  int lone_bursts = 4;
  int sparse_failed, sparse_decoded, symbols, lowest, nonzero, position;
  bit same;
  env.stall_is_error = 1;

  for (int i = 0; i < lone_bursts; i++) begin
    plan = two_frame_codeword();
    add_error_poly(plan, 0, lone, 100);
    words = line_codeword(plan, 0);
    received = words_to_symbols(words);
    syndromes = rs_syndromes(received);
    same = syndromes[0] == 1;
    for (int j = 1; j < ParitySymbols; j++) same &= syndromes[j] == 0;
    env.check(same, "lone syndrome error does not give S0 = 1 and S1..S31 = 0");
    env.check(!rs_decode(words, symbols), "reference decoder corrects the lone syndrome word");
    plan.gap = i == 0 ? 80 : MinStartGap;
    plans.push_back(plan);
  end

  for (int i = 0; i < 40; i++) begin
    plan = env.builder.random_burst(random_onu(), 1, $urandom_range(160, 20));
    env.builder.seal(plan);
    for (int c = 0; c < env.builder.codewords(plan); c++) begin
      target.delete();
      repeat (ParitySymbols) target.push_back(0);
      nonzero = $urandom_range(3, 1);
      for (int k = 0; k < nonzero; k++) begin
        do position = $urandom_range(ParitySymbols - 1, 0); while (target[position] != 0);
        target[position] = sym_t'($urandom_range(255, 1));
      end
      lowest = $urandom_range(4 * (codeword_data_words(plan, c) + ParityPerCw) - ParitySymbols, 0);
      add_error_poly(plan, c, error_for_syndromes(target, lowest), lowest);
      words = line_codeword(plan, c);
      received = words_to_symbols(words);
      syndromes = rs_syndromes(received);
      same = 1;
      foreach (target[j]) same &= syndromes[j] == target[j];
      env.check(same, $sformatf("sparse syndromes of burst %0d codeword %0d", i, c));
      if (rs_decode(words, symbols)) sparse_decoded++;
      else sparse_failed++;
    end
    plan.gap = MinStartGap;
    plans.push_back(plan);
  end
  run_and_check();

  env.check(env.model.cw_failed_total >= lone_bursts, "lone syndrome codewords not failed");
  figure("sparse_codewords", $sformatf(
         "%0d failed, %0d decoded by the reference", sparse_failed, sparse_decoded));
  line_rate_figures(env.first_word_cycle, 0);
endtask

// Starts 7 cycles apart, each cutting the burst before it after one word
task automatic cut_train(bit cut_last);
  usrx_plan plan;
  for (int i = 0; i < 4; i++) begin
    plan = env.builder.burst(random_onu(), 1, i % 2 == 0, '{20, 8, 0}, '{1, 0, 1});
    env.builder.seal(plan);
    // Errors only in the parity, because a header word from an undecoded codeword is not
    // corrected and would turn the cut into a header error
    env.builder.symbol_errors(plan, 0, $urandom_range(16, 1), 2, 0);
    if (i < 3 || cut_last) plan.send_words = 1;
    plan.gap = i == 0 ? 80 : MinStartGap;
    plans.push_back(plan);
  end
  for (int i = 0; i < 8; i++) begin
    plan = env.builder.random_burst(random_onu(), 1, $urandom_range(200, 3));
    env.builder.seal(plan);
    for (int c = 0; c < env.builder.codewords(plan); c++)
    env.builder.symbol_errors(plan, c, $urandom_range(16, 0), 0, 0);
    plan.gap = MinStartGap;
    plans.push_back(plan);
  end
endtask

task automatic test_review_cut_train();
  env.stall_is_error = 1;
  cut_train(0);
  cut_train(1);
  run_and_check();
  env.check(env.model.counters[CntTruncated] == 7, $sformatf(
            "cut train: %0d truncated bursts, 7 planned", env.model.counters[CntTruncated]));
  line_rate_figures(env.first_word_cycle, 0);
endtask

// One codeword parsed through 20 allocations while eight short bursts fill the decoder behind it
task automatic test_review_stall_ring();
  usrx_plan plan;
  int grants[$];
  bit dbru[$];
  env.stall_is_error = 1;
  for (int round = 0; round < 2; round++) begin
    grants = '{52};
    dbru   = '{1};
    repeat (19) begin
      grants.push_back(0);
      dbru.push_back($urandom_range(1, 0));
    end
    plan = env.builder.burst(random_onu(), 1, 0, grants, dbru);
    env.builder.seal(plan);
    env.check(plan.line.size() == LineWordsPerCw, "stall ring: first burst is not one codeword");
    env.builder.symbol_errors(plan, 0, 16, 0, round);
    plan.gap = 80;
    plans.push_back(plan);
    for (int i = 0; i < 8; i++) begin
      plan = env.builder.burst(random_onu(), 1, 0, '{0}, '{0});
      env.builder.seal(plan);
      env.check(plan.line.size() == 10, "stall ring: short burst is not 10 words");
      env.builder.symbol_errors(plan, 0, round == 0 ? 16 : $urandom_range(20, 1), 0, i % 2);
      plan.gap = MinStartGap;
      plans.push_back(plan);
    end
  end
  run_and_check();
  line_rate_figures(env.first_word_cycle, 0);
endtask

// A full descriptor queue, then undescribed starts every 7 cycles while its burst decodes
task automatic test_review_token_storm();
  usrx_plan plan;
  int grants[$];
  bit dbru[$];
  int storm = 48;
  grants = '{5 * DataPerCw - 2};
  dbru   = '{1};
  repeat (TbConfig.desc_depth - 1) begin
    grants.push_back(0);
    dbru.push_back($urandom_range(1, 0));
  end
  plan = env.builder.burst(random_onu(), 1, 1, grants, dbru);
  env.builder.seal(plan);
  for (int c = 0; c < env.builder.codewords(plan); c++)
    env.builder.symbol_errors(plan, c, 16, 0, 0);
  plan.gap = 80;
  plans.push_back(plan);
  repeat (storm) begin
    plan = add(env.builder.undescribed(1), 0);
    plan.gap = MinStartGap;
  end
  for (int i = 0; i < 4; i++) begin
    plan = add_random(1, $urandom_range(120, 3));
    plan.gap = MinStartGap;
  end
  run_and_check();
  env.check(env.model.counters[CntUndescribed] == storm, $sformatf(
            "token storm: %0d undescribed in the model, %0d sent",
            env.model.counters[CntUndescribed],
            storm
            ));
  line_rate_figures(env.first_word_cycle, 0, 1);
endtask

// Cut in the parity of the last codeword, after the trailer, with a BIP fault
task automatic test_review_bip_cut();
  usrx_plan plan;
  int cuts = 12;
  for (int i = 0; i < cuts; i++) begin
    plan = env.builder.random_burst(random_onu(), 1,
                                    i % 2 ? $urandom_range(54, 3) : $urandom_range(300, 55));
    env.builder.seal(plan, $urandom() | 32'h1);
    // A lone codeword is the one cut, so it is not decoded and data errors could reach the header
    if (i % 3 == 0)
      env.builder.symbol_errors(plan, 0, $urandom_range(16, 1), env.builder.codewords(plan
                                ) == 1 ? 2 : 0, 0);
    plan.send_words = plan.line.size() - $urandom_range(ParityPerCw, 1);
    plans.push_back(plan);
    case (i % 3)
      1: begin
        plan = add(env.builder.undescribed(0), 0);
        plan.kind = EventLost;
      end
      2: void'(add(env.builder.undescribed($urandom_range(10, 1)), 0));
      default: ;
    endcase
  end
  void'(add_random(1, 40));
  run_and_check();
  env.check(env.model.counters[CntTruncated] == cuts && env.model.counters[CntBipErrors] == 0,
            $sformatf(
            "bip cut: %0d truncated, %0d BIP errors in the model",
            env.model.counters[CntTruncated],
            env.model.counters[CntBipErrors]
            ));
endtask

// ONU mismatch and header failures in bursts that are also cut short
task automatic test_review_mismatch_cut();
  usrx_plan plan;
  int bursts = 16;
  int cut;
  for (int i = 0; i < bursts; i++) begin
    plan = env.builder.burst(random_onu(), i % 2, i % 4 < 2,
                             '{$urandom_range(60, 0), $urandom_range(40, 0)}, '{1, 0});
    if (i % 4 == 3) env.builder.flip_fs_header(plan, 3);
    else env.builder.wrong_onu(plan);
    if (i % 4 == 1) env.builder.flip_fs_header(plan, 1);
    env.builder.seal(plan);
    case (i % 4)
      0: cut = 1;
      1: cut = $urandom_range(14, 2);
      default: cut = $urandom_range(plan.line.size() - 1, 15);
    endcase
    plan.send_words = cut < plan.line.size() ? cut : plan.line.size() - 1;
    plans.push_back(plan);
  end
  void'(add_random(1, 40));
  run_and_check();
  env.check(env.model.counters[CntTruncated] == 0 && env.model.counters[CntHeaderErrors] == bursts,
            $sformatf(
            "mismatch cut: %0d truncated, %0d header errors in the model",
            env.model.counters[CntTruncated],
            env.model.counters[CntHeaderErrors]
            ));
endtask

// Record FIFO of the delay buffer. The architecture bounds it by counting the bursts that can own
// records: desc_depth + 1 of them, one short record each, and buf_depth / 54 + 1 full ones.
function automatic int record_bound();
  return int'(TbConfig.desc_depth) + 1 + int'(TbConfig.buf_depth) / DataPerCw + 1;
endfunction

// FEC burst in error whose zero-grant allocations come ahead of its data, so that the parser
// stalls while the buffer reads the burst out
function automatic usrx_plan stalling_burst(int data_words, int zero_allocs, bit ploam);
  int grants[$];
  bit dbru[$];
  usrx_plan plan;
  repeat (zero_allocs) begin
    grants.push_back(0);
    dbru.push_back($urandom_range(1, 0));
  end
  grants.push_back(data_words - 2 - (ploam ? MessageWords : 0));
  dbru.push_back(1);
  plan = env.builder.burst(random_onu(), 1, ploam, grants, dbru);
  env.builder.seal(plan);
  for (int c = 0; c < env.builder.codewords(plan); c++)
  env.builder.symbol_errors(plan, c, 16, 0, c % 2);
  return plan;
endfunction

// A stalling burst, then bursts of one descriptor 7 cycles apart, each cut after its header word.
// Every lost_every-th gap holds a lost event, which makes the cut, and every received_every-th
// burst of the train is a minimum burst with zero-grant allocations, received whole.
task automatic record_round(int data_words, int block_zero, int lost_every, int received_every);
  usrx_plan plan;
  int next_gap = MinStartGap;
  int lost_gap;

  plan = add(stalling_burst(data_words, block_zero, 1), 0);
  plan.gap = 80;

  for (int i = 0; i < 3 * int'(TbConfig.desc_depth); i++) begin
    if (received_every > 0 && i % received_every == received_every - 1) begin
      plan = add(stalling_burst(2, 6, 0), 0);
      plan.gap = next_gap;
      next_gap = MinStartGap;
      continue;
    end

    // The header word alone, with a PLOAMu message of which no word arrives
    plan = add(env.builder.burst(random_onu(), 1, i % 3 == 0, '{$urandom_range(40, 0)}, '{1}));
    plan.send_words = 1;
    plan.gap = next_gap;
    next_gap = MinStartGap;

    // The lost event takes one of the idle cycles 2 to 5 after the word, so the next start still
    // comes 7 cycles after it
    if (lost_every > 0 && i % lost_every == lost_every - 1) begin
      lost_gap = $urandom_range(4, 1);
      plan = add(env.builder.burst(random_onu(), 1, 0, '{$urandom_range(40, 0)}, '{1}));
      plan.kind = EventLost;
      plan.gap = lost_gap;
      next_gap = MinStartGap - 1 - lost_gap;
    end
  end

  plan = add(stalling_burst(DataPerCw, 6, 1), 0);
  plan.gap = next_gap;
endtask

task automatic test_review_record_bound();
  int bound = record_bound();
  int data_words[4] = '{DataPerCw, DataPerCw + 9, 2 * DataPerCw, 8 * DataPerCw};
  int high_water;
  env.check(bound == int'(usrx_record_depth(TbConfig.desc_depth, TbConfig.buf_depth)), $sformatf(
            "record bound %0d, the package sizes the FIFO for %0d",
            bound,
            usrx_record_depth(
                TbConfig.desc_depth, TbConfig.buf_depth
            )
            ));

  // Held low, so every PLOAMu message after the first few is dropped
  env.ready_percent = 0;

  // Plain cut trains behind stalls of none, 6 and half the descriptor queue, then trains with a
  // lost event in every gap and with minimum bursts and lost events mixed in
  foreach (data_words[i]) begin
    record_round(data_words[i], 0, 0, 0);
    record_round(data_words[i], 6, 0, 0);
    record_round(data_words[i], int'(TbConfig.desc_depth) / 2, 0, 0);
    record_round(data_words[i], 6, 1, 0);
    record_round(data_words[i], 6, 2, 5);
  end
  run_and_check();

  high_water = record_high_water();
  figure("record_high_water", $sformatf("%0d of %0d", high_water, bound));
  figure("buffer_high_water", $sformatf("%0d of %0d", buffer_high_water(), TbConfig.buf_depth));
  figure("line_stalls", $sformatf("%0d max %0d", env.stalls, env.max_stall));
  figure("ploam", $sformatf("%0d stored, %0d dropped", env.ploam_matched, env.ploam_dropped_seen));
  env.check(env.ploam_dropped_seen > 0, "record bound: no PLOAMu message was dropped");
  env.check(high_water <= bound, "record FIFO high-water mark above its bound");
endtask

// ---------------------------------------------------------------------------
// Random traffic
// ---------------------------------------------------------------------------

class random_knobs;
  rand int data_words;
  rand int gap;
  rand int fault;
  rand bit fec;
  constraint shape_c {
    data_words dist {
      [  3 :   20] :/ 40,
      [ 21 :  200] :/ 45,
      [201 : 1200] :/ 15
    };
    gap dist {
      MinStartGap :/ 50,
      [MinStartGap + 1 : 40] :/ 50
    };
    fault inside {[0 : 99]};
    fec dist {
      1 :/ 3,
      0 :/ 1
    };
  }
endclass

task automatic test_random(int bursts);
  usrx_plan plan;
  random_knobs knobs = new();
  int faults;
  env.ready_percent = 60;
  env.desc_gap_max  = 2;
  for (int i = 0; i < bursts; i++) begin
    env.check(knobs.randomize() == 1, "randomize");
    faults = (i == bursts - 1) ? 99 : knobs.fault;
    if (faults == 0) begin
      plan = add(env.builder.undescribed($urandom_range(50, 1)), 0);
    end else begin
      plan = env.builder.random_burst(random_onu(), knobs.fec, knobs.data_words);
      case (faults)
        1: env.builder.flip_fs_header(plan, $urandom_range(3, 1));
        2: env.builder.wrong_onu(plan);
        3, 4:
        foreach (plan.header_positions[j])
        if ($urandom_range(3, 0) == 0) env.builder.flip_xgem_header(plan, j, $urandom_range(3, 1));
        5:
        if (plan.header_positions.size() > 0 && !$test$plusargs("no_overrun"))
          env.builder.overrun_pli(plan, $urandom_range(plan.header_positions.size() - 1, 0));
        6: foreach (plan.dbru_positions[j]) env.builder.bad_crc(plan, j);
        default: ;
      endcase
      env.builder.seal(plan, faults == 7 ? $urandom() : 0);
      if (knobs.fec && faults >= 8 && faults < 40)
        for (int c = 0; c < env.builder.codewords(plan); c++)
        env.builder.symbol_errors(plan, c, (faults < 12 && !$test$plusargs("no_failed_cw"
                                  )) ? $urandom_range(40, 0) : $urandom_range(16, 0),
                                  $urandom_range(2, 0), $urandom_range(1, 0));
      if (!knobs.fec && faults >= 8 && faults < 12)
        env.builder.line_bit_errors(plan, $urandom_range(3, 1));
      case (faults)
        90: plan.kind = EventLost;
        91: plan.kind = EventNone;
        92: plan.send_words = $urandom_range(plan.line.size() - 1, 1);
        93: plan.extra_words = $urandom_range(30, 1);
        94: plan.late = 1;
        95: plan.hole_percent = 10;
        default: ;
      endcase
      plans.push_back(plan);
    end
    plan.gap = knobs.gap;
  end
  // PLOAMu backpressure in phases, from none to a port held almost closed
  fork
    begin
      fork
        forever begin
          env.ready_percent = $urandom_range(2, 0) == 0 ? $urandom_range(2, 0) : 100;
          env.wait_cycles($urandom_range(8000, 200));
        end
      join_none
      env.run(plans);
      disable fork;
    end
  join
  // Under Verilator the drivers' last assignments can be lost with the processes that disable
  // fork ends, which left phy_valid high and fed excess words into the counter reads
  env.idle_inputs();
  plans.delete();
  env.drain();
  env.check_registers();
  figure("bursts", $sformatf("%0d in %0d cycles", bursts, env.last_word_cycle - env.first_word_cycle
         ));
  figure("ploam", $sformatf("%0d stored, %0d dropped", env.ploam_matched, env.ploam_dropped_seen));
endtask

// ---------------------------------------------------------------------------
// Resets
// ---------------------------------------------------------------------------

task automatic reset_during(int plan_index, int delay);
  // The inner fork keeps disable fork away from the PLOAMu ready driver
  fork
    begin
      fork
        env.run(plans);
        begin
          while (!plans[plan_index].event_sent) @(posedge clk);
          env.wait_cycles(delay);
        end
      join_any
      disable fork;
    end
  join
  plans.delete();
  env.reset($urandom_range(6, 1));
endtask

task automatic test_reset_mid_burst();
  for (int round = 0; round < 4; round++) begin
    void'(add_random(1, 40));
    void'(add_random(round % 2, 600));
    for (int i = 0; i < 4; i++) void'(add_random(1, 50));
    reset_during(1, 20 + 100 * round);
  end
  for (int i = 0; i < 10; i++) void'(add_random(i % 2, $urandom_range(200, 3)));
  run_and_check();
endtask

task automatic test_reset_mid_traffic();
  for (int round = 0; round < 4; round++) begin
    for (int i = 0; i < 20; i++) void'(add_random(i % 2, $urandom_range(80, 3)));
    env.ready_percent = 30;
    reset_during(12 + round, $urandom_range(12, 0));
  end
  for (int i = 0; i < 10; i++) void'(add_random(i % 2, $urandom_range(200, 3)));
  run_and_check();
endtask

// A descriptor, a start and an APB access all in the first cycle out of reset
task automatic test_reset_first_cycle();
  usrx_plan plan;
  logic [ApbDataW-1:0] value;
  for (int round = 0; round < 3; round++) begin
    plan = env.builder.sealed_burst(random_onu(), round % 2, 0, '{6}, '{1});
    void'(add_random(1, 20));
    env.run(plans);
    plans.delete();
    env.drain();

    @(negedge clk);
    vif.rst_n = 0;
    env.idle_inputs();
    repeat (3) @(negedge clk);
    vif.rst_n = 1;

    // Inputs set at the second edge meet the third, the first that can take a transfer
    repeat (2) @(posedge clk);
    vif.desc_valid <= 1;
    vif.desc <= plan.desc[0];
    vif.phy_valid <= 1;
    vif.phy_data <= $urandom();
    vif.psel <= 1;
    vif.penable <= 0;
    vif.pwrite <= 0;
    vif.paddr <= RegId;
    @(posedge clk);
    env.check(vif.desc_ready, "descriptor not taken at the third edge after reset");
    vif.desc_valid <= 0;
    vif.phy_valid  <= 0;
    vif.penable    <= 1;
    @(posedge clk);
    env.check(vif.pready && vif.prdata == IdValue, $sformatf(
              "ID access phase at the fourth edge after reset: pready %0d data %08x",
              vif.pready,
              vif.prdata
              ));
    vif.psel <= 0;
    vif.penable <= 0;
    env.check(env.ready_rise_edge == ResetLeaveEdge, $sformatf(
              "desc_ready rose at edge %0d after rst_n", env.ready_rise_edge));

    figure("desc_ready_rise", $sformatf("edge %0d after rst_n rose", env.ready_rise_edge));

    // The descriptor taken is matched by the next start
    plans.push_back(plan);
    plan.push = 0;
    plan.gap  = 3;
    void'(add_random(0, 20));
    env.run(plans);
    plans.delete();
  end
  run_and_check();
endtask

// ---------------------------------------------------------------------------
// Registers
// ---------------------------------------------------------------------------

task automatic test_regs();
  logic [ApbAddrW-1:0] unmapped[5] = '{12'h014, 12'h034, 12'h0fc, 12'h150, 12'hffc};
  logic [ApbDataW-1:0] value;
  logic [ApbDataW-1:0] unused;
  bit err;
  usrx_plan plan;

  env.reg_read(RegId, value);
  env.check(value == IdValue, $sformatf("ID reads %08x", value));
  env.reg_read(RegCtrl, value);
  env.check(value == 32'h1, $sformatf("CTRL after reset reads %08x", value));
  env.reg_read(RegIdlePort, value);
  env.check(value == 32'hffff, $sformatf("IDLE_PORT after reset reads %08x", value));
  env.reg_read(RegIrqMask, value);
  env.check(value == 0, $sformatf("IRQ_MASK after reset reads %08x", value));

  // Unmapped addresses and read-only registers
  foreach (unmapped[i]) begin
    logic [ApbAddrW-1:0] addr = unmapped[i];
    env.apb(0, addr, '0, value, err);
    env.check(err && value == 0, $sformatf("read of %03x: pslverr %0d data %08x", addr, err, value
              ));
    env.apb(1, addr, 32'hffff_ffff, unused, err);
    env.check(err, $sformatf("write to %03x without pslverr", addr));
  end
  env.apb(1, RegId, 32'h0, unused, err);
  env.check(!err, "write to ID gave pslverr");
  env.reg_read(RegId, value);
  env.check(value == IdValue, "write to ID changed it");
  env.apb(1, RegCounter, 32'h55, unused, err);
  env.check(!err, "write to COUNTER[0] gave pslverr");
  env.reg_write(RegIrqMask, 32'h0000_00a5);
  env.reg_read(RegIrqMask, value);
  env.check(value[7:0] == 8'ha5, $sformatf("IRQ_MASK reads %08x after writing a5", value));
  env.reg_write(RegIrqMask, 32'h0);
  env.reg_write(RegIdlePort, 32'h0000_beef);
  env.reg_read(RegIdlePort, value);
  env.check(value[15:0] == 16'hbeef, $sformatf("IDLE_PORT reads %08x after writing beef", value));
  env.reg_write(RegIdlePort, 32'h0000_ffff);
  env.reg_write(RegOnuSel, 32'h0000_0005);
  env.reg_read(RegOnuSel, value);
  env.check(value[9:0] == 10'd5, $sformatf("ONU_SEL reads %08x after writing 5", value));

  // Traffic that sets several causes
  for (int i = 0; i < 6; i++) begin
    plan = env.builder.random_burst(i, 1, 120);
    if (i == 1) env.builder.flip_fs_header(plan, 3);
    void'(add(plan));
    if (i == 2) plan.kind = EventLost;
  end
  void'(add(env.builder.undescribed(4), 0));
  void'(add_random(1, 30));
  run_and_check();

  // Interrupt line against the mask
  env.reg_read(RegIrqStatus, value);
  env.check(!vif.irq, "irq high with every cause masked");
  env.reg_write(RegIrqMask, 32'h0000_00ff);
  env.wait_cycles(2);
  env.check(vif.irq == (value[7:0] != 0), "irq does not follow IRQ_STATUS with the mask open");
  env.reg_write(RegIrqStatus, value);
  env.reg_read(RegIrqStatus, value);
  env.check(value == 0, $sformatf("IRQ_STATUS after clearing reads %02x", value));
  env.wait_cycles(2);
  env.check(!vif.irq, "irq high after every cause was cleared");

  // Counter clear, per-ONU clear on read, an ONU beyond num_onu
  env.reg_write(RegCtrl, 32'h3);
  env.reg_read(RegCtrl, value);
  env.check(value == 32'h1, $sformatf("CTRL reads %08x after the clear", value));
  env.check_registers();
  foreach (env.onus_used[onu]) if (onu < TbConfig.num_onu) env.check_onu(onu, 1);
  env.check_registers();
  env.check_onu(TbConfig.num_onu + 3);

  // Events ignored while disabled; the burst in progress is still received
  plan = add(env.builder.random_burst(random_onu(), 1, 100));
  plan = add(env.builder.random_burst(random_onu(), 0, 30));
  env.run(plans);
  plans.delete();
  env.wait_cycles(50);
  env.reg_write(RegCtrl, 32'h0);
  env.wait_cycles(10);
  for (int i = 0; i < 3; i++) begin
    plan = add(env.builder.random_burst(random_onu(), 0, 30));
    plan.push = 0;
  end
  plans[1].kind = EventLost;
  env.run(plans);
  plans.delete();
  env.wait_cycles(10);
  env.reg_write(RegCtrl, 32'h1);
  env.wait_cycles(10);
  void'(add_random(1, 40));
  run_and_check();
endtask

// ---------------------------------------------------------------------------
// CTRL.enable, keys half a range apart, many allocations
// ---------------------------------------------------------------------------

// Events ignored while disabled: a start in mid-burst does not cut it, and its words count
// toward the burst in progress
task automatic test_disable();
  usrx_plan long_plan, plan;
  bit disabled = 0;
  long_plan = add(env.builder.random_burst(random_onu(), 1, 600));
  long_plan.send_words = 300;
  plan = add(env.builder.random_burst(random_onu(), 0, 40));
  plan.gap = 1;
  plan = add(env.builder.undescribed(long_plan.line.size()), 0);
  for (int i = 0; i < long_plan.line.size(); i++) plan.line[i] = long_plan.line[i];
  plan.gap = 2;
  plan = add(env.builder.undescribed(0), 0);
  plan.kind = EventLost;
  fork
    env.run(plans);
    begin
      while (!long_plan.event_sent) @(posedge clk);
      env.wait_cycles(100);
      env.reg_write(RegCtrl, 32'h0);
      disabled = 1;
    end
  join
  plans.delete();
  env.check(disabled, "CTRL.enable was not cleared in time");
  env.wait_cycles(20);
  env.reg_write(RegCtrl, 32'h1);
  env.wait_cycles(10);
  void'(add_random(1, 40));
  run_and_check();
  env.check(env.model.counters[CntMissed] == 1 && env.model.counters[CntTruncated] == 0,
            "disable: one missed burst and no cut");
endtask

function automatic void set_key(usrx_plan plan, int frame, int start_time);
  plan.frame = FrameW'(frame);
  plan.start_time = TimeW'(start_time);
  foreach (plan.desc[i]) begin
    plan.desc[i].frame = FrameW'(frame);
    plan.desc[i].start_time = TimeW'(start_time);
  end
endfunction

// Frames 32,767 apart compare as older, 32,768 apart as neither
task automatic test_key_compare();
  usrx_plan plan;
  plan = add(env.builder.random_burst(random_onu(), 1, 30));
  set_key(plan, 1000, 10);
  plan.kind = EventNone;
  plan = add(env.builder.undescribed(0), 0);
  set_key(plan, 1000 + 32767, 0);
  plan.kind = EventLost;

  plan = add(env.builder.random_burst(random_onu(), 1, 30));
  set_key(plan, 1000 + 32767, 5);
  plan = add(env.builder.random_burst(random_onu(), 0, 30));
  set_key(plan, 1000 + 32767, 6);
  plan.kind = EventNone;
  plan = add(env.builder.undescribed(10), 0);
  set_key(plan, (1000 + 32767 + 32768) % 65536, 6);
  plan = add(env.builder.undescribed(10), 0);
  set_key(plan, 1000 + 32767, 6);

  // Same frame, StartTime decides, then a key across the wrap
  plan = add(env.builder.random_burst(random_onu(), 1, 30));
  set_key(plan, 65535, 100);
  plan.kind = EventNone;
  plan = add(env.builder.random_burst(random_onu(), 0, 30));
  set_key(plan, 65535, 101);
  plan = add(env.builder.random_burst(random_onu(), 1, 30));
  set_key(plan, 0, 0);
  run_and_check();
  env.check(env.model.counters[CntMissed] == 2 && env.model.counters[CntUndescribed] == 2,
            $sformatf(
            "key compare: %0d missed, %0d undescribed",
            env.model.counters[CntMissed],
            env.model.counters[CntUndescribed]
            ));
endtask

task automatic test_many_allocs();
  int grants[$];
  bit dbru  [$];
  int count;
  for (int i = 0; i < 12; i++) begin
    grants.delete();
    dbru.delete();
    count = $urandom_range(TbConfig.desc_depth < 20 ? TbConfig.desc_depth : 20, 8);
    repeat (count) begin
      grants.push_back($urandom_range(12, 0));
      dbru.push_back($urandom_range(1, 0));
    end
    void'(add(env.builder.burst(random_onu(), i % 2, i % 3 == 0, grants, dbru)));
  end
  run_and_check();
endtask

// ---------------------------------------------------------------------------
// Counters read while traffic runs
// ---------------------------------------------------------------------------

// Traffic without frames that overrun their allocation, on a few ONUs
task automatic live_traffic(int bursts);
  usrx_plan plan;
  for (int i = 0; i < bursts; i++) begin
    plan = env.builder.random_burst($urandom_range(3, 0), i % 3 != 0, $urandom_range(150, 3));
    case (i % 7)
      1: env.builder.flip_fs_header(plan, $urandom_range(3, 1));
      2: foreach (plan.dbru_positions[j]) env.builder.bad_crc(plan, j);
      3:
      foreach (plan.header_positions[j])
      if ($urandom_range(2, 0) == 0) env.builder.flip_xgem_header(plan, j, $urandom_range(3, 1));
      default: ;
    endcase
    env.builder.seal(plan, i % 5 == 0 ? $urandom() : 0);
    for (int c = 0; c < env.builder.codewords(plan); c++)
    env.builder.symbol_errors(plan, c, $urandom_range(16, 0), 0, 0);
    if (i % 11 == 5) plan.kind = EventLost;
    if (i % 13 == 6) plan.kind = EventNone;
    plan.gap = $urandom_range(20, MinStartGap);
    plans.push_back(plan);
  end
  void'(add_random(1, 20));
endtask

task automatic test_counters_live();
  bit done = 0;
  int reads = 0;
  env.log_counters = 1;
  live_traffic(150);
  fork
    begin
      env.run(plans);
      done = 1;
    end
    while (!done) begin
      env.live_counter_read($urandom_range(NumCounters - 1, 0));
      reads++;
      env.wait_cycles($urandom_range(5, 0));
    end
  join
  plans.delete();
  env.drain();
  env.check_registers();
  env.check_live_final();
  figure("live_counter_reads", $sformatf("%0d", reads));
endtask

// ONU windows with clear on read while reports land: every update in exactly one window
task automatic test_onu_live();
  bit done = 0;
  int reads = 0;
  longint cleared[4][NumOnuCounters];
  longint low, high;
  logic [ApbDataW-1:0] value;
  env.log_counters = 1;
  foreach (cleared[i, j]) cleared[i][j] = 0;
  live_traffic(150);
  fork
    begin
      env.run(plans);
      done = 1;
    end
    while (!done) begin
      int onu = $urandom_range(3, 0);
      bit clear = $urandom_range(1, 0);
      longint select_cycle, window_cycle;
      env.reg_write(RegOnuSel, (clear ? 32'h1_0000 : 32'h0) | 32'(onu));
      @(negedge clk);
      select_cycle = env.last_apb_cycle;
      for (int i = 0; i < NumOnuCounters; i++) begin
        env.reg_read(RegOnuSymbols + ApbAddrW'(4 * i), value);
        @(negedge clk);
        if (i == 0) window_cycle = env.last_apb_cycle;
        low  = env.onu_logged(onu, i, select_cycle - 1) - cleared[onu][i];
        high = env.onu_logged(onu, i, window_cycle) - cleared[onu][i];
        env.check(value >= low && value <= high, $sformatf(
                  "ONU %0d window %0d reads %0d, expected %0d to %0d", onu, i, value, low, high));
        if (clear) cleared[onu][i] += value;
      end
      reads++;
      env.wait_cycles($urandom_range(20, 0));
    end
  join
  plans.delete();
  env.drain();

  // What is left plus what was cleared is every update
  for (int onu = 0; onu < 4; onu++)
    for (int i = 0; i < NumOnuCounters; i++) env.model.onu_counters[onu][i] -= cleared[onu][i];
  env.check_registers();
  figure("onu_window_reads", $sformatf("%0d", reads));
endtask

// ---------------------------------------------------------------------------
// Latency of a full codeword
// ---------------------------------------------------------------------------

task automatic test_latency();
  usrx_plan plan;
  longint start, first_beat;
  int from_start[$], from_cw_end[$];
  for (int i = 0; i < 4; i++) begin
    env.builder.fill_percent = 0;
    plan = env.builder.burst(random_onu(), 1, 0, '{2 * DataPerCw - 2}, '{0});
    env.builder.seal(plan);
    if (i % 2) for (int c = 0; c < 2; c++) env.builder.symbol_errors(plan, c, 16, 0, 0);
    plan.gap = 50;
    plans.push_back(plan);
    env.start_cycles.delete();
    env.sof_cycles.delete();
    env.run(plans);
    plans.delete();
    env.wait_cycles(1500);
    if (env.start_cycles.size() == 1 && env.sof_cycles.size() > 0) begin
      start = env.start_cycles[0];
      first_beat = env.sof_cycles[0];
      from_start.push_back(int'(first_beat - start));
      from_cw_end.push_back(int'(first_beat - (start + LineWordsPerCw - 1)));
    end
  end
  env.check(from_start.size() == 4, "latency: first beats not seen");
  env.drain();
  env.check_registers();
  foreach (from_start[i]) begin
    figure("latency_start_to_first_beat", $sformatf(
           "%0d cycles%s", from_start[i], i % 2 ? " with 16 errors" : ""));
    figure("latency_cw_end_to_first_beat", $sformatf(
           "%0d cycles%s", from_cw_end[i], i % 2 ? " with 16 errors" : ""));
    env.check(from_start[i] < TbConfig.buf_depth,
              "latency from the start word beyond the delay buffer's depth in words");
  end
endtask

// ---------------------------------------------------------------------------
// Cover points that the other tests reach only by chance
// ---------------------------------------------------------------------------

// A reset while the decoder holds a burst, every error class in the data and in the parity of a
// full last codeword, last codewords of one word, two words and a full codeword, and bursts cut
// by the lost event of the next one
task automatic test_cover_corners();
  usrx_plan plan;
  int counts[6] = '{1, 8, 15, 16, 17, 24};
  int lengths[4] = '{DataPerCw + 1, 2, 2 * DataPerCw, DataPerCw + 20};
  int cuts = 0;

  // A reset once a burst has left the line and before its outputs are out
  plan = add(env.builder.random_burst(random_onu(), 1, 2 * DataPerCw));
  env.run(plans);
  plans.delete();
  env.wait_cycles(10);
  env.check(env.model.exp_report.size() == 1, "cover corners: report out before the reset");
  env.reset();

  foreach (counts[i])
    for (int region = 1; region <= 2; region++) begin
      plan = env.builder.burst(random_onu(), 1, i % 2,
                               '{2 * DataPerCw - 2 - (i % 2) * MessageWords}, '{1});
      env.builder.seal(plan);
      env.check(env.builder.codewords(plan) == 2 && plan.line.size() == 2 * LineWordsPerCw,
                "cover corners: error burst is not two full codewords");
      env.builder.symbol_errors(plan, 1, counts[i], region, i % 2);
      plans.push_back(plan);
    end

  foreach (lengths[i]) begin
    plan = env.builder.burst(random_onu(), 1, 0, '{lengths[i] - 2}, '{i % 2});
    env.builder.seal(plan);
    plans.push_back(plan);
  end

  // The lost event of a described burst ends the burst in progress
  for (int i = 0; i < 4; i++) begin
    plan = add(env.builder.random_burst(random_onu(), i % 2, $urandom_range(300, 120)));
    plan.send_words = $urandom_range(100, 20);
    plan = add(env.builder.random_burst(random_onu(), 1, $urandom_range(60, 3)));
    plan.kind = EventLost;
    plan.gap = 1;
    cuts++;
  end
  void'(add_random(1, 40));
  run_and_check();
  env.check(env.model.counters[CntTruncated] == cuts && env.model.counters[CntLost] == cuts,
            $sformatf(
            "cover corners: %0d truncated and %0d lost in the model, %0d planned",
            env.model.counters[CntTruncated],
            env.model.counters[CntLost],
            cuts
            ));
endtask

// ---------------------------------------------------------------------------
// Counter and interrupt races
// ---------------------------------------------------------------------------

// The tests below place an event and a register access on chosen clock edges. Edge k is the
// edge at which the environment's cycle becomes k. An input driven for edge k is the event of
// cycle k and an access phase sampled at edge k is the access of cycle k.

typedef enum int {
  RaceExcessWord,
  RaceUndescribedLost,
  RaceUndescribedStart,
  RaceLostBurst,
  RaceCrcRecord,
  RaceHecFailure,
  RacePloamStored,
  RaceLongBurst
} race_stimulus_e;

// Cycles from an undescribed event to its cause, and the age at which a read must see an event
// at the input (undescribed events, excess words, long bursts) or an output transfer
localparam int UndescribedCauseCycles = 3;
localparam int InputEventAge = 5;
localparam int OutputEventAge = 4;

// Cycles from an input to the counter event that it raises
localparam int UndescribedRaiseCycles = 2;
localparam int ExcessRaiseCycles = 3;
localparam int LongRaiseCycles = 1;

// Returns just after the given clock edge, once the environment has sampled it
task automatic edge_wait(longint target);
  if (env.cycle >= target)
    env.error($sformatf("edge %0d asked for at edge %0d", target, env.cycle));
  while (env.cycle < target) begin
    @(posedge clk);
    #1ps;
  end
endtask

// A register access whose access phase is sampled at the given edge
task automatic apb_at(longint target, bit write, logic [ApbAddrW-1:0] addr,
                      logic [ApbDataW-1:0] wdata, output logic [ApbDataW-1:0] rdata);
  bit err;
  edge_wait(target - 2);
  env.apb(write, addr, wdata, rdata, err);
  #1ps;
  env.check(!err && env.last_apb_cycle == target, $sformatf(
            "access to %03x at edge %0d, planned for %0d (pslverr %0d)",
            addr,
            env.last_apb_cycle,
            target,
            err
            ));
endtask

// One event at the given edge: a lone excess word, a lost event or a one-word start for a key
// nobody described, the lost event of a burst described ahead, the start of a described burst
// played word by word, or the desc_depth-th descriptor of a long burst
task automatic race_stimulus(race_stimulus_e kind, usrx_plan plan, longint target);
  longint taken = env.model.descriptors_taken;

  // A long burst: the descriptor that makes it long, then its last one
  if (kind == RaceLongBurst) begin
    edge_wait(target - 1);
    vif.desc_valid <= 1;
    vif.desc <= plan.desc[TbConfig.desc_depth-1];
    edge_wait(target);
    vif.desc_valid <= 0;
    env.check(
        env.model.descriptors_taken == taken + 1, $sformatf(
        "race: descriptor %0d of a long burst not taken at edge %0d", TbConfig.desc_depth, target));
    env.push_desc(plan.desc[TbConfig.desc_depth]);
    return;
  end

  edge_wait(target - 1);
  vif.phy_frame <= plan.frame;
  vif.phy_start_time <= plan.start_time;
  if (kind inside {RaceCrcRecord, RaceHecFailure, RacePloamStored}) begin
    foreach (plan.line[i]) begin
      vif.phy_valid <= 1;
      vif.phy_start <= i == 0;
      vif.phy_data  <= plan.line[i];
      edge_wait(target + i);
    end
  end else begin
    if (kind inside {RaceExcessWord, RaceUndescribedStart}) begin
      vif.phy_valid <= 1;
      vif.phy_data  <= $urandom();
    end
    if (kind == RaceUndescribedStart) vif.phy_start <= 1;
    if (kind inside {RaceUndescribedLost, RaceLostBurst}) vif.phy_lost <= 1;
    edge_wait(target);
  end
  vif.phy_valid <= 0;
  vif.phy_start <= 0;
  vif.phy_lost  <= 0;
endtask

// Counters and causes back to a known state on both sides, with nothing in flight
task automatic race_settle();
  env.wait_cycles(60);
  env.reg_write(RegCtrl, 32'h3);
  env.reg_write(RegIrqStatus, 32'hff);
  env.wait_cycles(4);
endtask

function automatic usrx_plan race_plan(race_stimulus_e kind);
  usrx_plan plan;
  case (kind)
    RaceLostBurst: plan = env.builder.burst(random_onu(), 1, 0, '{4, 0}, '{1, 1});
    RaceCrcRecord: begin
      plan = env.builder.burst(random_onu(), 0, 0, '{1}, '{1});
      env.builder.bad_crc(plan, 0);
      env.builder.seal(plan);
    end
    RaceHecFailure: begin
      plan = env.builder.burst(random_onu(), 0, 0, '{12}, '{0});
      env.builder.flip_xgem_header(plan, 0, 3);
      env.builder.seal(plan);
    end
    RacePloamStored: plan = env.builder.sealed_burst(random_onu(), 0, 1, '{1}, '{1});
    RaceLongBurst: plan = uniform_long_burst(TbConfig.desc_depth + 1);
    default: plan = env.builder.undescribed(0);
  endcase
  return plan;
endfunction

// One run: the event at edge E and an access at edge E + offset. Returns the edges of the burst
// report and of its last status record less E (-1 without a burst) and the first edge after E at
// which irq is high (-1 if none).
task automatic race_run(race_stimulus_e kind, logic [ApbAddrW-1:0] addr, bit write,
                        logic [ApbDataW-1:0] wdata, int offset, output logic [ApbDataW-1:0] rdata,
                        output longint report_delay, output longint record_delay,
                        output longint irq_delay);
  usrx_plan plan = race_plan(kind);
  longint event_edge;
  longint reports = env.reports_matched;
  bit watching = 1;
  bit described = kind inside {RaceLostBurst, RaceCrcRecord, RaceHecFailure, RacePloamStored,
                               RaceLongBurst};
  race_settle();
  if (kind == RaceLongBurst)
    for (int i = 0; i < TbConfig.desc_depth - 1; i++) env.push_desc(plan.desc[i]);
  else if (described) foreach (plan.desc[i]) env.push_desc(plan.desc[i]);
  if (described) env.wait_cycles(10);
  event_edge = env.cycle + 12;
  irq_delay  = -1;
  fork
    race_stimulus(kind, plan, event_edge);
    begin
      apb_at(event_edge + offset, write, addr, wdata, rdata);
      env.wait_cycles(40);
      watching = 0;
    end
    // irq is read just after each edge, so the value seen after edge k is that of cycle k + 1
    begin
      edge_wait(event_edge - 1);
      while (watching) begin
        if (vif.irq && irq_delay < 0) irq_delay = env.cycle + 1 - event_edge;
        edge_wait(env.cycle + 1);
      end
    end
  join

  // The records of a long burst follow its last descriptor, one a cycle
  if (kind == RaceLongBurst) env.wait_cycles(TbConfig.desc_depth + 60);
  report_delay = -1;
  record_delay = -1;
  if (described) begin
    env.check(env.reports_matched == reports + 1, $sformatf("race %s: no report", kind.name()));
    report_delay = env.last_report_cycle - event_edge;
    record_delay = env.last_record_cycle - event_edge;
  end
endtask

// The cycle of the register state that a read returns, behind its access phase: the irq pin
// tells the first cycle in which IRQ_STATUS holds a cause, and reads at successive edges tell the
// first access that returns it
task automatic measure_read_lag();
  logic [ApbDataW-1:0] value;
  longint report_delay, record_delay, irq_delay, set_cycle = -1;
  int first_seen = -1;
  env.reg_write(RegIrqMask, 32'd1 << IrqLostMissed);
  for (int offset = 8; offset <= 16; offset++) begin
    race_run(RaceLostBurst, RegIrqStatus, 0, '0, offset, value, report_delay, record_delay,
             irq_delay);
    if (set_cycle < 0) set_cycle = irq_delay;
    env.check(irq_delay == set_cycle && irq_delay > 0, $sformatf(
              "race: irq rose %0d cycles after a lost event, %0d before", irq_delay, set_cycle));
    if (value[IrqLostMissed] && first_seen < 0) first_seen = offset;
  end
  env.reg_write(RegIrqMask, 32'h0);
  env.check(first_seen >= set_cycle, $sformatf(
            "race: IRQ_STATUS read set at +%0d, before irq rose at +%0d", first_seen, set_cycle));
  figure("read_lag", $sformatf(
         "IRQ_STATUS reads set from the access at +%0d, irq high from +%0d", first_seen, set_cycle
         ));
endtask

// The cycle in which a counter event is raised, counted from the event of the run
function automatic int raise_cycle(race_stimulus_e kind, counter_e index, longint report_delay,
                                   longint record_delay);
  case (kind)
    RaceExcessWord: return ExcessRaiseCycles;
    RaceUndescribedLost, RaceUndescribedStart: return UndescribedRaiseCycles;
    RaceLongBurst: return LongRaiseCycles;
    default: return int'(index == CntCrcFailures ? record_delay : report_delay);
  endcase
endfunction

// A read is given only as a bound: it sees an event at least four cycles after its output
// transfer, or five after the input for an undescribed event, an excess word or a long burst,
// and never in the cycle in which the event is raised. A CTRL clear is exact: it drops every
// event raised in its access-phase cycle or before and keeps every later one. Each run starts
// with the counter at 0 and the event counts 1.
task automatic race_counter(race_stimulus_e kind, counter_e index);
  logic [ApbDataW-1:0] value;
  logic [ApbAddrW-1:0] addr = RegCounter + ApbAddrW'(4 * index);
  longint report_delay, record_delay, first_report, first_record, irq_delay;
  int raised, base, age, first_seen = -1, last_kept = -100, first_lost = 100;
  string name = $sformatf("race %s %s", index.name(), kind.name());
  string transfers = "";
  bit output_event = kind inside {RaceLostBurst, RaceCrcRecord};
  bit kept;

  // Where the outputs fall, and so the event
  race_run(kind, addr, 0, '0, 0, value, first_report, first_record, irq_delay);
  raised = raise_cycle(kind, index, first_report, first_record);
  base = output_event ? raised : 0;
  age = output_event ? OutputEventAge : InputEventAge;
  if (output_event)
    transfers = $sformatf("; report at +%0d, record at +%0d", first_report, first_record);

  // Reads
  for (int offset = base; offset <= base + 8; offset++) begin
    race_run(kind, addr, 0, '0, offset, value, report_delay, record_delay, irq_delay);
    if (output_event)
      env.check(report_delay == first_report && record_delay == first_record, $sformatf(
                "%s: report and record at +%0d and +%0d, before at +%0d and +%0d",
                name,
                report_delay,
                record_delay,
                first_report,
                first_record
                ));
    env.check(value <= 1, $sformatf("%s: read %0d after one event", name, value));
    if (value == 1 && first_seen < 0) first_seen = offset;
    if (first_seen >= 0)
      env.check(value == 1, $sformatf(
                "%s: read at +%0d misses the event seen at +%0d", name, offset, first_seen));
  end
  env.check(first_seen > raised && first_seen <= base + age, $sformatf(
            "%s: first read that sees the event at +%0d, expected +%0d to +%0d",
            name,
            first_seen,
            raised + 1,
            base + age
            ));

  // Clears
  for (int offset = raised - 3; offset <= raised + 3; offset++) begin
    race_run(kind, RegCtrl, 1, 32'h3, offset, value, report_delay, record_delay, irq_delay);
    if (output_event)
      env.check(report_delay == first_report && record_delay == first_record, $sformatf(
                "%s: report and record at +%0d and +%0d, before at +%0d and +%0d",
                name,
                report_delay,
                record_delay,
                first_report,
                first_record
                ));
    env.reg_read(addr, value);
    kept = offset < raised;
    env.check(value == (kept ? 1 : 0), $sformatf(
              "%s: clear at +%0d with the event raised at +%0d reads %0d, expected %0d",
              name,
              offset,
              raised,
              value,
              kept
              ));
    env.check(value == env.model.counters[index], $sformatf(
              "%s: clear at +%0d reads %0d, the model has %0d",
              name,
              offset,
              value,
              env.model.counters[index]
              ));
    if (value == 1) last_kept = offset;
    if (value == 0 && first_lost == 100) first_lost = offset;
  end
  figure($sformatf("clear_race_%s_%s", index.name(), kind.name()), $sformatf(
         "raised at +%0d; a clear at +%0d keeps the event, at +%0d loses it; reads see it from +%0d%s",
         raised,
         last_kept,
         first_lost,
         first_seen,
         transfers
         ));
endtask

// The HEC, delineation and PLOAMu counts are raised after the start word and no later than the
// report, so only a clear before the start word must keep the event and one at or after the
// report must lose it. In between the outcome may change once. The model takes such an event as
// raised when it predicts it, so it is not compared here, and the next run clears both sides.
task automatic race_bounded(race_stimulus_e kind, counter_e index);
  logic [ApbDataW-1:0] value;
  logic [ApbAddrW-1:0] addr = RegCounter + ApbAddrW'(4 * index);
  longint report_delay, record_delay, first_report, first_record, irq_delay;
  int last_kept = -100;
  string name = $sformatf("race %s %s", index.name(), kind.name());
  bit lost = 0;

  race_run(kind, addr, 0, '0, 0, value, first_report, first_record, irq_delay);
  for (int offset = -2; offset <= first_report + 1; offset++) begin
    race_run(kind, RegCtrl, 1, 32'h3, offset, value, report_delay, record_delay, irq_delay);
    env.check(report_delay == first_report, $sformatf(
              "%s: report at +%0d, before at +%0d", name, report_delay, first_report));
    env.reg_read(addr, value);
    env.check(value <= 1, $sformatf("%s: read %0d after one event", name, value));
    if (offset < 0)
      env.check(value == 1, $sformatf(
                "%s: clear at +%0d, before the start word, lost the event", name, offset));
    if (offset >= first_report)
      env.check(
          value == 0, $sformatf(
          "%s: clear at +%0d, with the report at +%0d, kept the event", name, offset, first_report
          ));
    if (lost)
      env.check(value == 0, $sformatf(
                "%s: clear at +%0d kept the event that an earlier clear lost", name, offset));
    if (value == 1) last_kept = offset;
    else lost = 1;
  end

  figure($sformatf("clear_race_%s_%s", index.name(), kind.name()), $sformatf(
         "a clear at +%0d keeps the event, at +%0d loses it; report at +%0d",
         last_kept,
         last_kept + 1,
         first_report
         ));
endtask

// A clear while a long burst's frames leave. XGEM_FRAMES then counts the frames whose first beat
// comes after the clear. The model predicts the burst's frames only at its last word, so it has to
// take back those seen before the clear.
task automatic race_clear_mid_burst();
  usrx_plan plan;
  logic [ApbDataW-1:0] value;
  longint clear_cycle;
  int frames_before, after = 0;
  int fill_percent = env.builder.fill_percent;
  int max_payload_words = env.builder.max_payload_words;

  // Frames of up to 40 words, so that many leave before the burst ends
  env.builder.fill_percent = 0;
  env.builder.max_payload_words = 40;
  plan = env.builder.burst(random_onu(), 1, 0, '{20 * DataPerCw}, '{0});
  env.builder.fill_percent = fill_percent;
  env.builder.max_payload_words = max_payload_words;
  race_settle();
  frames_before = env.sof_cycles.size();
  void'(add(plan));
  fork
    env.run(plans);
    begin
      while (env.sof_cycles.size() < frames_before + 5) env.wait_cycles(1);
      env.reg_write(RegCtrl, 32'h3);
      #1ps;
      clear_cycle = env.last_apb_cycle;
    end
  join
  plans.delete();
  env.drain();

  foreach (env.sof_cycles[i]) if (i >= frames_before && env.sof_cycles[i] > clear_cycle) after++;
  env.check(
      env.last_word_cycle > clear_cycle && after > 0 &&
            after < env.sof_cycles.size() - frames_before,
      "race mid-burst: the clear did not fall between the first frame and the last word");
  env.reg_read(RegCounter + ApbAddrW'(4 * CntXgemFrames), value);
  env.check(
      value == after, $sformatf(
      "race mid-burst: XGEM_FRAMES reads %0d, with %0d frames begun after the clear", value, after
      ));
  env.check_registers();
  figure("clear_mid_burst", $sformatf(
         "clear at cycle %0d, last word at %0d; %0d of %0d frames counted",
         clear_cycle,
         env.last_word_cycle,
         after,
         env.sof_cycles.size() - frames_before
         ));
endtask

task automatic test_race_counter_clear();
  race_counter(RaceUndescribedLost, CntUndescribed);
  race_counter(RaceUndescribedStart, CntUndescribed);
  race_counter(RaceLostBurst, CntLost);
  race_counter(RaceCrcRecord, CntCrcFailures);
  race_counter(RaceCrcRecord, CntBursts);
  race_counter(RaceLongBurst, CntLongBursts);
  race_bounded(RaceHecFailure, CntHecFailed);
  race_bounded(RaceHecFailure, CntDelineationLosses);
  race_bounded(RacePloamStored, CntPloamReceived);
  race_clear_mid_burst();
  race_settle();
  void'(add_random(1, 40));
  void'(add_random(0, 40));
  run_and_check();
endtask

// A cause is set in the cycle after its report, or three cycles after an undescribed event,
// whatever the mask, and irq follows it in the same cycle. A W1C write whose access ends at the
// edge that sets the cause leaves it set; one edge later clears it. The writes are aimed at the
// cycle the specification gives.
task automatic race_irq(race_stimulus_e kind, irq_cause_e cause);
  logic [ApbDataW-1:0] value;
  logic [ApbDataW-1:0] mask = 32'd1 << cause;
  longint delay, record_delay, irq_delay, set_cycle, expected;
  string report_note = "";
  bit kept;

  env.reg_write(RegIrqMask, mask);
  race_run(kind, RegId, 0, '0, 2, value, delay, record_delay, irq_delay);
  set_cycle = irq_delay;
  expected  = (kind == RaceLostBurst) ? delay + 1 : UndescribedCauseCycles;
  if (delay >= 0) report_note = $sformatf(", report at +%0d", delay);
  env.check(set_cycle == expected, $sformatf(
            "race cause %s: irq high from cycle +%0d after the event, expected +%0d%s",
            cause.name(),
            set_cycle,
            expected,
            report_note
            ));
  figure($sformatf("irq_cycle_%s_%s", cause.name(), kind.name()), $sformatf(
         "irq high from cycle +%0d after the event%s", set_cycle, report_note));

  // The cause is set at the edge that opens its cycle
  for (int offset = -2; offset <= 2; offset++) begin
    race_run(kind, RegIrqStatus, 1, mask, int'(expected) - 1 + offset, value, delay, record_delay,
             irq_delay);
    env.check(irq_delay == set_cycle, $sformatf(
              "race cause %s: irq high from +%0d, %0d before", cause.name(), irq_delay, set_cycle));
    env.reg_read(RegIrqStatus, value);
    kept = offset <= 0;
    env.check((value & mask) == (kept ? mask : 0), $sformatf(
              "race cause %s: W1C at edge %0d from the edge that sets it reads %02x, expected %0s",
              cause.name(),
              offset,
              value[7:0],
              kept ? "set" : "clear"
              ));
  end
  env.reg_write(RegIrqMask, 32'h0);
endtask

task automatic test_race_excess_words();
  race_counter(RaceExcessWord, CntExcessWords);
  race_settle();
  void'(add_random(1, 40));
  run_and_check();
endtask

task automatic test_race_irq_clear();
  measure_read_lag();
  race_irq(RaceLostBurst, IrqLostMissed);
  race_settle();
  void'(add_random(1, 40));
  void'(add_random(0, 40));
  run_and_check();
endtask

task automatic test_race_irq_undescribed();
  race_irq(RaceUndescribedLost, IrqUndescribed);
  race_irq(RaceUndescribedStart, IrqUndescribed);
  race_settle();
  void'(add_random(1, 40));
  void'(add_random(0, 40));
  run_and_check();
endtask

// ---------------------------------------------------------------------------
// Long bursts: counter timing, a reset in mid-drop and CTRL.enable cleared
// ---------------------------------------------------------------------------

// Allocations of 1 word, and the ONU and flags of the first descriptor on every one, so that the
// tail left after a reset reads as a burst of its own
function automatic usrx_plan uniform_long_burst(int allocs);
  int grants[$];
  bit dbru[$];
  usrx_plan plan;
  repeat (allocs) begin
    grants.push_back(1);
    dbru.push_back(0);
  end
  plan = env.builder.burst(random_onu(), 0, 0, grants, dbru);
  foreach (plan.desc[i]) begin
    plan.desc[i].onu_id = plan.desc[0].onu_id;
    plan.desc[i].fec = 0;
    plan.desc[i].ploam = 0;
  end
  env.builder.seal(plan);
  return plan;
endfunction

// LONG_BURSTS read in the cycle of the desc_depth-th descriptor (the value before it) and
// InputEventAge cycles after it (the value after it)
task automatic long_counter_read(int offset);
  usrx_plan plan = uniform_long_burst(TbConfig.desc_depth + 1);
  logic [ApbDataW-1:0] value;
  longint take_edge;
  race_settle();
  for (int i = 0; i < TbConfig.desc_depth - 1; i++) env.push_desc(plan.desc[i]);
  env.wait_cycles(4);
  take_edge = env.cycle + 10;
  fork
    begin
      edge_wait(take_edge - 1);
      vif.desc_valid <= 1;
      vif.desc <= plan.desc[TbConfig.desc_depth-1];
      edge_wait(take_edge);
      vif.desc_valid <= 0;
      env.check(env.model.counters[CntLongBursts] == 1, $sformatf(
                "long counter: descriptor %0d not taken at edge %0d", TbConfig.desc_depth, take_edge
                ));
    end
    apb_at(take_edge + offset, 0, RegCounter + ApbAddrW'(4 * CntLongBursts), '0, value);
  join
  env.check(value == ((offset >= InputEventAge) ? 1 : 0), $sformatf(
            "LONG_BURSTS read %0d at %0d cycles from the descriptor that made the burst long",
            value,
            offset
            ));
  env.push_desc(plan.desc[TbConfig.desc_depth]);
  env.wait_cycles(100);
endtask

task automatic test_long_burst_corners();
  usrx_plan plan;

  // Counter timing
  long_counter_read(0);
  long_counter_read(InputEventAge);

  // A reset once the burst is dropped and before its last descriptor. The descriptors offered
  // after it are a burst of their own, with the key of the first of them, which the start of the
  // whole burst then matches.
  plan = uniform_long_burst(TbConfig.desc_depth + 4);
  for (int i = 0; i < TbConfig.desc_depth + 1; i++) env.push_desc(plan.desc[i]);
  env.wait_cycles(20);
  env.reset($urandom_range(6, 1));
  for (int i = TbConfig.desc_depth + 1; i < plan.desc.size(); i++) env.push_desc(plan.desc[i]);
  plan.push = 0;
  plans.push_back(plan);
  void'(add_random(1, 40));
  run_and_check();
  env.check(env.model.counters[CntLongBursts] == 0 && env.model.counters[CntBursts] == 2,
            "long corners: the tail after the reset was not received as a burst in the model");

  // CTRL.enable cleared: the burst is still dropped at the descriptor port, and its start is
  // ignored
  env.reg_write(RegCtrl, 32'h0);
  plan = add(uniform_long_burst(TbConfig.desc_depth + 2), 0);
  plan.start_after = TbConfig.desc_depth;
  plan.start_delay = 30;
  env.run(plans);
  plans.delete();
  env.wait_cycles(50);
  env.reg_write(RegCtrl, 32'h1);
  for (int i = 0; i < 4; i++) void'(add_random(i % 2, $urandom_range(100, 3)));
  run_and_check();
  env.check(env.model.counters[CntLongBursts] == 1 && env.model.counters[CntUndescribed] == 0,
            "long corners: the burst sent while disabled was not dropped alone in the model");
endtask

// ---------------------------------------------------------------------------
// Counter saturation, on a configuration with narrow counters
// ---------------------------------------------------------------------------

task automatic test_counter_saturation();
  longint limit = (longint'(1) << TbConfig.counter_w) - 1;
  int onu = 3;
  int codewords = 20;
  usrx_plan plan;
  env.check(TbConfig.counter_w <= 16, $sformatf(
            "counter saturation: counters of %0d bits take too long to fill", TbConfig.counter_w));

  // Excess words ahead of the first start
  env.wait_cycles(5);
  repeat (limit + 20) begin
    vif.phy_valid <= 1;
    vif.phy_data  <= $urandom();
    @(posedge clk);
  end
  vif.phy_valid <= 0;

  // Lost events nobody described
  for (longint i = 0; i <= limit + 5; i++) begin
    plan = add(env.builder.undescribed(0), 0);
    plan.kind = EventLost;
    plan.gap = 1;
  end
  env.run(plans);
  plans.delete();

  // Symbols of one ONU, 16 in every codeword
  for (int i = 0; i * codewords * CorrectLimit <= limit; i++) begin
    plan = env.builder.burst(onu, 1, 0, '{codewords * DataPerCw - 2}, '{1});
    env.builder.seal(plan);
    for (int c = 0; c < codewords; c++) env.builder.symbol_errors(plan, c, 16, 0, c % 2);
    plans.push_back(plan);
  end

  // BIP errors of the same ONU, 32 in every burst
  for (int i = 0; i * 32 <= limit; i++) begin
    plan = env.builder.burst(onu, 0, 0, '{4}, '{1});
    env.builder.seal(plan, 32'hffff_ffff);
    plans.push_back(plan);
  end
  run_and_check();
  env.check(
      env.model.counters[CntExcessWords] == limit &&
            env.model.counters[CntUndescribed] == limit &&
            env.model.counters[CntSymbols] == limit &&
            env.model.counters[CntBipErrors] == limit &&
            env.model.onu_counters[onu][0] == limit &&
            env.model.onu_counters[onu][2] == limit,
      "counter saturation: the model's counters did not all reach the limit");

  // Still at the limit after more events
  plan = add(env.builder.burst(onu, 0, 0, '{4}, '{1}), 0);
  env.builder.seal(plan, 32'h0000_00ff);
  plan.extra_words = 10;
  run_and_check();

  // A clear starts the global counters again, the per-ONU ones only clear on read
  env.reg_write(RegCtrl, 32'h3);
  env.check_onu(onu, 1);
  plan = add(env.builder.burst(onu, 1, 0, '{60}, '{1}), 0);
  env.builder.seal(plan, 32'h0000_0003);
  env.builder.symbol_errors(plan, 0, 5, 0, 0);
  run_and_check();
  env.check(env.model.counters[CntBipErrors] == 2 && env.model.onu_counters[onu][0] == 5,
            "counter saturation: counts after the clear");
endtask

// ---------------------------------------------------------------------------
// Mixed traffic: long bursts among faulty ones, register races and resets
// ---------------------------------------------------------------------------

// The HEC, delineation and PLOAMu counts are raised anywhere from a burst's start word to its
// report, and the model takes them as raised when it predicts them. After a clear with a burst in
// flight the model is therefore not exact for these counters until the next settled clear.
function automatic bit bounded_counter(int index);
  return index inside {CntHecCorrected, CntHecFailed, CntDelineationLosses, CntPloamReceived,
                       CntPloamDropped};
endfunction

// Long bursts need the queue to themselves, so no burst ahead of them may wait without an event
// or be cut short, which holds its descriptors until the long burst's own event. The end of a list
// is kept clear too, for the list that follows it.
function automatic void clear_queue_ahead(int last = plans.size() - 2, int count = 3);
  for (int i = last; i >= 0 && i > last - count; i--) begin
    if (plans[i].kind == EventNone) plans[i].kind = EventStart;
    plans[i].late = 0;
    plans[i].send_words = -1;
  end
endfunction

// One plan of mixed traffic: a long burst, an undescribed event or a burst with a random fault
function automatic usrx_plan mix_plan(bit allow_long, bit allow_undescribed);
  usrx_plan plan;
  int pick = $urandom_range(99, 0);
  int timing = $urandom_range(2, 0);
  bit fec = $urandom_range(3, 0) != 0;
  bit ploam = $urandom_range(1, 0);
  bit dbru = $urandom_range(1, 0);
  int allocs, faults, extra, errors;

  if (allow_long && pick < 12) begin
    extra = $urandom_range(2 * TbConfig.desc_depth, 1);
    plan  = long_burst(random_onu(), fec, ploam, dbru, extra, $urandom_range(30, 1));
    case (timing)
      0: begin
        plan.start_after = $urandom_range(TbConfig.desc_depth - 1, 1);
        plan.start_delay = $urandom_range(3, 1);
      end
      1: plan.start_delay = $urandom_range(200, 60);
      default: ;
    endcase
    if ($urandom_range(3, 0) == 0) plan.kind = EventLost;
    clear_queue_ahead();
  end else if (allow_undescribed && pick < 20) begin
    plan = add(env.builder.undescribed($urandom_range(40, 1)), 0);
    if ($urandom_range(2, 0) == 0) plan.kind = EventLost;
  end else begin
    allocs = $urandom_range(TbConfig.desc_depth, 1);
    plan   = env.builder.random_burst(random_onu(), fec, $urandom_range(300, allocs + 2), allocs);
    faults = $urandom_range(99, 0);
    case (faults)
      1: env.builder.flip_fs_header(plan, $urandom_range(3, 1));
      2: env.builder.wrong_onu(plan);
      3, 4, 5:
      foreach (plan.header_positions[j])
      if ($urandom_range(3, 0) == 0) env.builder.flip_xgem_header(plan, j, $urandom_range(3, 1));
      6:
      if (plan.header_positions.size() > 0)
        env.builder.overrun_pli(plan, $urandom_range(plan.header_positions.size() - 1, 0));
      7, 8: foreach (plan.dbru_positions[j]) env.builder.bad_crc(plan, j);
      default: ;
    endcase
    env.builder.seal(plan, faults == 9 ? $urandom() : 0);
    if (fec && faults >= 10 && faults < 45)
      for (int c = 0; c < env.builder.codewords(plan); c++) begin
        errors = faults < 16 ? $urandom_range(40, 0) : $urandom_range(16, 0);
        env.builder.symbol_errors(plan, c, errors, $urandom_range(2, 0), $urandom_range(1, 0));
      end
    if (!fec && faults >= 10 && faults < 16)
      env.builder.line_bit_errors(plan, $urandom_range(3, 1));
    case (faults)
      90, 91: plan.kind = EventLost;
      92: if (allow_undescribed) plan.kind = EventNone;
      93, 94: plan.send_words = $urandom_range(plan.line.size() - 1, 1);
      95: plan.extra_words = $urandom_range(30, 1);
      96: if (allow_undescribed) plan.late = 1;
      97: plan.hole_percent = 10;
      default: ;
    endcase
    // A burst that holds its descriptors up to the next event must leave room for the next burst,
    // or that one turns undescribed and holds its own in turn
    if (plans.size() > 0 && plans[$].desc.size() + plan.desc.size() > TbConfig.desc_depth)
      clear_queue_ahead(plans.size() - 1, 1);
    plans.push_back(plan);
  end
  plan.gap = $urandom_range(19, 0) == 0 ? $urandom_range(1500, 300) :
      $urandom_range(40, MinStartGap);
  return plan;
endfunction

localparam int PloamIdleCycles = 100;
localparam int MixSettleLimit = 20_000;

bit mix_stop;
bit mix_hold_ready;
bit mix_bounded_exact = 1;
logic [7:0] mix_irq_exact = 8'hff;
longint mix_event_cycle = -100;
longint mix_last_clear = -1;
int mix_clears[2];
int mix_w1cs[2];
int mix_compared;
int mix_skipped;

// PLOAMu backpressure in phases, open while the registers are compared at a quiet point
task automatic mix_ready_phases();
  forever begin
    env.ready_percent = mix_hold_ready ? 100 :
        $urandom_range(3, 0) == 0 ? $urandom_range(10, 0) : $urandom_range(100, 50);
    env.wait_cycles($urandom_range(3000, 100));
  end
endtask

logic [7:0] mix_causes = 8'h00;
logic [7:0] mix_mask = 8'h00;
longint mix_cause_change = -100;
longint mix_mask_change = -100;
longint mix_undescribed_due[$];
int mix_pin_checks;

// Causes 0 to 4 from the ports alone: a report's causes in the cycle of its transfer, an
// undescribed event's two cycles after it (the model's counter event tells which events were
// undescribed). A W1C write goes first, so that a cause raised in the cycle of its write stays
// set. The irq pin is checked against these causes while the mask holds no other and neither has
// changed for a few cycles.
task automatic mix_watch();
  bit seen, write, report, irq;
  logic [7:0] cleared, raised, previous, mask_data;
  logic [ApbAddrW-1:0] addr;
  usrx_report_t br;
  forever begin
    @(posedge clk);
    seen = vif.phy_start || vif.phy_lost;
    write = vif.psel && vif.penable && vif.pready && vif.pwrite;
    addr = vif.paddr;
    mask_data = vif.pwdata[7:0];
    report = vif.br_valid;
    br = vif.br;
    irq = vif.irq;
    #1ps;
    if (!env.active) continue;
    if (seen) mix_event_cycle = env.cycle;
    foreach (env.model.raising[i])
    if (env.model.raising[i].index == CntUndescribed &&
        env.model.raising[i].cycle == env.cycle + UndescribedRaise)
      mix_undescribed_due.push_back(env.cycle + UndescribedRaise);

    previous = mix_causes;
    cleared  = (write && addr == RegIrqStatus) ? mask_data : '0;
    raised   = '0;
    if (report) begin
      raised[IrqHeader] = br.outcome inside {OutcomeHeaderFail, OutcomeOnuMismatch};
      raised[IrqCwFailed] = br.cw_failed > 0;
      raised[IrqLostMissed] = br.outcome inside {OutcomeLost, OutcomeMissed};
      raised[IrqTruncated] = br.outcome == OutcomeTruncated;
    end
    while (mix_undescribed_due.size() > 0 && mix_undescribed_due[0] <= env.cycle) begin
      void'(mix_undescribed_due.pop_front());
      raised[IrqUndescribed] = 1;
    end
    mix_causes = (mix_causes & ~cleared) | raised;
    if (mix_causes != previous) mix_cause_change = env.cycle;
    if (write && addr == RegIrqMask) begin
      mix_mask = mask_data;
      mix_mask_change = env.cycle;
    end

    if ((mix_mask & 8'he0) == 0 && env.cycle - mix_cause_change > 3 &&
        env.cycle - mix_mask_change > 3) begin
      env.check(irq == ((mix_causes & mix_mask) != 0), $sformatf(
                "irq %0d with causes %02x and mask %02x", irq, mix_causes, mix_mask));
      mix_pin_checks++;
    end
  end
endtask

// No burst on the line, every report and PLOAMu message of the bursts before out, and no event or
// report in the last cycles: every count and cause is then raised on both sides
function automatic bit mix_settled();
  return env.model.line_state != env.model.LineReceiving && env.model.exp_report.size() == 0 &&
      env.model.exp_ploam.size() == 0 && env.seen_ploam.size() == 0 && !env.ploam_open &&
      !vif.pl_valid && env.cycle - env.last_report_cycle > 2 && env.cycle - mix_event_cycle > 4;
endfunction

// A clear or a W1C write, racing with the traffic; whether it was settled is judged in its
// access-phase cycle
task automatic mix_clear();
  env.reg_write(RegCtrl, 32'h3);
  #1ps;
  mix_last_clear = env.last_apb_cycle;
  mix_bounded_exact = mix_settled();
  mix_clears[mix_bounded_exact]++;
endtask

task automatic mix_w1c(logic [7:0] mask);
  bit settled;
  env.reg_write(RegIrqStatus, 32'(mask));
  #1ps;
  settled = mix_settled();
  mix_irq_exact = settled ? mix_irq_exact | mask : mix_irq_exact & ~mask;
  mix_w1cs[settled]++;
endtask

// Half the accesses are aimed at an event on the line or a descriptor taken, so that their access
// phase falls in the cycles where the event's counts and causes are raised
task automatic mix_aim();
  int waited = 0;
  if ($urandom_range(1, 0)) return;
  do begin
    @(posedge clk);
    waited++;
  end while (!(vif.phy_start || vif.phy_lost || (vif.desc_valid && vif.desc_ready) ||
               (vif.phy_valid && env.model.line_state == env.model.LineExcess)) && waited < 500);
  repeat ($urandom_range(1, 0)) @(posedge clk);
endtask

task automatic mix_agitate_once(bit clears, bit w1cs);
  logic [7:0] mask;
  int op;
  env.wait_cycles($urandom_range(300, 10));
  if (mix_stop) return;
  op = $urandom_range(9, 0);
  if (op < 4 && clears) begin
    mix_aim();
    mix_clear();
  end else if (op < 8 && w1cs) begin
    mix_aim();
    mix_w1c(8'($urandom_range(255, 1)));
  end else begin
    // Half the masks hold causes 0 to 4 only, under which the irq pin is checked
    mask = $urandom_range(1, 0) ? $urandom_range(31, 0) : $urandom_range(255, 0);
    env.reg_write(RegIrqMask, 32'(mask));
  end
endtask

// Every counter and cause against the model, except those that a racing access left open
task automatic mix_compare(string where, bit onus);
  logic [ApbDataW-1:0] value;
  counter_e name;
  int skipped = 0;
  for (int i = 0; i < NumCounters; i++) begin
    env.reg_read(RegCounter + ApbAddrW'(4 * i), value);
    if (bounded_counter(i) && !mix_bounded_exact) begin
      skipped++;
      continue;
    end
    name = counter_e'(i);
    env.check(value == 32'(env.model.counters[i]), $sformatf(
              "%s: COUNTER[%0d] %s expected %0d, read %0d",
              where,
              i,
              name.name(),
              env.model.counters[i],
              value
              ));
    mix_compared++;
  end
  if (skipped > 0)
    $display(
        "%s: %0d counters not compared, the clear at cycle %0d met a burst in flight",
        where,
        skipped,
        mix_last_clear
    );
  mix_skipped += skipped;
  // Causes 0 to 4 against the ports, 5 to 7 against the model where it is exact
  env.reg_read(RegIrqStatus, value);
  env.check(value[4:0] == mix_causes[4:0], $sformatf(
            "%s: IRQ_STATUS causes 4:0 expected %02x, read %02x", where, mix_causes[4:0], value[4:0]
            ));
  env.check(((mix_causes ^ env.model.irq_causes) & mix_irq_exact & 8'h1f) == 0, $sformatf(
            "%s: the model's causes %02x differ from those at the ports %02x",
            where,
            env.model.irq_causes,
            mix_causes
            ));
  env.check(((value[7:5] ^ env.model.irq_causes[7:5]) & mix_irq_exact[7:5]) == 0, $sformatf(
            "%s: IRQ_STATUS causes 7:5 expected %01x, read %01x, compared bits %01x",
            where,
            env.model.irq_causes[7:5],
            value[7:5],
            mix_irq_exact[7:5]
            ));
  if (mix_irq_exact[7:5] != 3'b111)
    $display(
        "%s: IRQ_STATUS bits 7:5 %01x not compared, their last W1C met a cause in flight",
        where,
        ~mix_irq_exact[7:5]
    );
  if (onus) foreach (env.onus_used[onu]) env.check_onu(onu);
endtask

// With the PLOAMu port open, messages still expected once it has been idle for a while and every
// burst is parsed were dropped, as at the end of a test. Left to the drain, they would hold it to
// its limit.
int mix_port_idle;

function automatic bit mix_ploam_decided();
  mix_port_idle = vif.pl_valid ? 0 : mix_port_idle + 1;
  if (mix_port_idle <= PloamIdleCycles || env.model.exp_report.size() > 0 ||
      env.model.line_state == env.model.LineReceiving || env.seen_ploam.size() > 0 ||
      env.ploam_open)
    return 0;
  while (env.model.exp_ploam.size() > 0) env.ploam_dropped(env.model.exp_ploam.pop_front());
  return 1;
endfunction

task automatic mix_drain();
  int waited = 0;
  env.idle_inputs();
  env.ready_percent = 100;
  mix_port_idle = 0;
  do begin
    env.wait_cycles(1);
    waited++;
  end while (!mix_ploam_decided() && waited < MixSettleLimit);
  env.drain();
endtask

// Registers while a round runs: racing accesses, a compare and a settled clear at the quiet
// point, then racing accesses of one kind
task automatic mix_registers(usrx_plan before_quiet, usrx_plan quiet, bit phase_w1c);
  while (!mix_stop && !before_quiet.event_sent) mix_agitate_once(1, 1);

  mix_hold_ready = 1;
  env.ready_percent = 100;
  mix_port_idle = 0;
  while (!mix_stop && !quiet.event_sent && !(mix_settled() &&
         env.cycle - env.last_output_cycle > 8 && env.cycle - env.last_word_cycle > 8 &&
         env.cycle - mix_event_cycle > 8 && env.model.exp_status.size() == 0)) begin
    env.wait_cycles(1);
    void'(mix_ploam_decided());
  end
  env.check(!quiet.event_sent && !mix_stop, $sformatf(
            "mixed traffic: no quiet point before the burst of frame %0d", quiet.frame));
  if (!quiet.event_sent && !mix_stop) begin
    mix_compare("quiet point", 0);
    env.check(!quiet.event_sent && env.cycle - env.last_output_cycle > 8,
              "mixed traffic: the quiet point ended before its compare");
    mix_w1c(8'hff);
    mix_clear();
    env.check(mix_bounded_exact && mix_irq_exact == 8'hff,
              "mixed traffic: the accesses at the quiet point were not settled");
  end
  mix_hold_ready = 0;

  while (!mix_stop) mix_agitate_once(!phase_w1c, phase_w1c);
endtask

// Rounds of mixed traffic with clears, W1C writes and mask writes at random points. A quiet spell
// halfway or later through each round, with no long burst or undescribed event near it, compares
// the registers in mid-round.
task automatic test_mix_long_regs(int rounds, int bursts);
  usrx_plan before_quiet, quiet;
  int quiet_index;
  env.strict_queue_limits = 1;
  env.desc_gap_max = 2;
  fork
    mix_watch();
  join_none
  for (int round = 0; round < rounds; round++) begin
    quiet_index = $urandom_range(3 * bursts / 4, bursts / 2);
    for (int i = 0; i < bursts; i++) begin
      bit plain = i >= quiet_index - 1 && i <= quiet_index + TbConfig.burst_depth + 3;
      usrx_plan plan = mix_plan(!plain, !plain);
      // Received whole, so that the line is idle through the quiet spell
      if (i == quiet_index - 1) begin
        before_quiet = plan;
        plan.send_words = -1;
      end
      if (i == quiet_index) begin
        quiet = plan;
        plan.gap = 4000;
      end
    end
    clear_queue_ahead(plans.size() - 1);
    mix_stop = 0;
    fork
      begin
        fork
          mix_ready_phases();
          watch_descriptor_queue();
        join_none
        env.run(plans);
        mix_stop = 1;
        disable fork;
      end
      mix_registers(before_quiet, quiet, round % 2);
    join
    plans.delete();
    mix_drain();
    mix_compare($sformatf("end of round %0d", round), 1);
  end
  figure("accesses", $sformatf(
         "%0d clears (%0d racing), %0d W1C writes (%0d racing)",
         mix_clears[0] + mix_clears[1],
         mix_clears[0],
         mix_w1cs[0] + mix_w1cs[1],
         mix_w1cs[0]
         ));
  figure("compares", $sformatf(
         "%0d counter values compared, %0d left open; %0d irq pin checks",
         mix_compared,
         mix_skipped,
         mix_pin_checks
         ));
  figure("long_events", $sformatf(
         "%0d before the drop, %0d before the last descriptor, %0d after it, %0d lost",
         env.long_orders[LongEventBeforeDrop],
         env.long_orders[LongEventBeforeLast],
         env.long_orders[LongEventAfterLast],
         env.long_lost
         ));
  figure("cycles", $sformatf("%0d", env.cycle));
  env.check(mix_clears[0] > 0 && mix_w1cs[0] > 0, "mixed traffic: no access raced the traffic");
endtask

typedef enum int {
  MixResetMidBurst,
  MixResetLongDrop,
  MixResetQueued,
  MixResetAnytime
} mix_reset_e;

int mix_resets[4];
int mix_reset_fired[4];
int mix_tails;
int mix_phases[3];

// What the reset meets, as the model sees it
function automatic reset_phase_e mix_phase();
  if (env.model.line_state == env.model.LineReceiving) return ResetReceiving;
  if (env.model.exp_status.size() > 0 || env.model.exp_report.size() > 0 ||
      env.model.exp_beat.size() > 0 || env.model.exp_ploam.size() > 0)
    return ResetDraining;
  return ResetIdle;
endfunction

// Waits for the point of a reset of the given kind; a point that never comes leaves the traffic to
// run out, and the reset then falls between rounds
task automatic mix_reset_point(mix_reset_e kind, usrx_plan target);
  int count;
  case (kind)
    MixResetMidBurst: begin
      while (!target.event_sent) @(posedge clk);
      env.wait_cycles($urandom_range(target.line.size() + 40, 0));
    end
    MixResetLongDrop: begin
      count = $urandom_range(target.desc.size(), TbConfig.desc_depth);
      while (target.taken < count && !target.event_sent) @(posedge clk);
      env.wait_cycles($urandom_range(20, 0));
    end
    MixResetQueued: begin
      while (!target.pushed) @(posedge clk);
      env.wait_cycles($urandom_range(4, 0));
    end
    default: env.wait_cycles($urandom_range(20_000, 1));
  endcase
  mix_reset_fired[kind]++;
endtask

// The descriptors of the burst that was being pushed at the reset, offered again as a burst of
// their own with a lost event or a start of random words
function automatic usrx_plan mix_tail(usrx_plan cut[$]);
  usrx_plan tail;
  foreach (cut[i])
  if (cut[i].push && cut[i].taken > 0 && cut[i].taken < cut[i].desc.size()) begin
    tail = new();
    for (int j = cut[i].taken; j < cut[i].desc.size(); j++) tail.desc.push_back(cut[i].desc[j]);
    tail.frame = cut[i].frame;
    tail.start_time = cut[i].start_time;
    if ($urandom_range(1, 0)) begin
      tail.kind = EventLost;
    end else begin
      // Random words of the whole length, so that the burst is not left open behind its start
      usrx_burst shape = new();
      shape.desc = tail.desc;
      repeat (shape.line_words()) tail.line.push_back($urandom());
    end
    tail.gap = $urandom_range(40, MinStartGap);
    mix_tails++;
    return tail;
  end
  return null;
endfunction

// Rounds of mixed traffic, each broken by a reset of the block alone: in mid-burst, while a long
// burst is dropped or between its last descriptor and its event, while descriptors wait for their
// events, or at any cycle. The traffic then resumes and is checked to the end of the round.
task automatic test_mix_reset(int rounds);
  usrx_plan cut[$];
  usrx_plan target, tail;
  mix_reset_e kind;
  int count, target_index, extra;
  bit fec, ploam;
  env.strict_queue_limits = 1;
  env.desc_gap_max = 2;
  for (int round = 0; round < rounds; round++) begin
    kind = mix_reset_e'(round % 4);
    fec = $urandom_range(1, 0);
    ploam = $urandom_range(1, 0);
    count = $urandom_range(30, 8);
    target_index = $urandom_range(count - 2, 1);
    for (int i = 0; i < count; i++) begin
      if (i == target_index && kind == MixResetLongDrop) begin
        extra = $urandom_range(2 * TbConfig.desc_depth, 1);
        target = long_burst(random_onu(), fec, ploam, 1, extra, $urandom_range(300, 100));
        target.gap = $urandom_range(40, MinStartGap);
        clear_queue_ahead();
      end else if (i == target_index) begin
        target = mix_plan(0, 0);
      end else begin
        void'(mix_plan(1, 1));
      end
    end
    if (kind == MixResetMidBurst) begin
      target.kind = EventStart;
      target.late = 0;
      target.send_words = -1;
    end
    clear_queue_ahead(plans.size() - 1);
    mix_resets[kind]++;
    cut = plans;
    fork
      begin
        fork
          env.run(plans);
          mix_reset_point(kind, target);
          watch_descriptor_queue();
          mix_ready_phases();
        join_any
        disable fork;
      end
    join
    plans.delete();
    mix_phases[mix_phase()]++;
    env.reset($urandom_range(6, 1));

    tail = mix_tail(cut);
    if (tail != null) plans.push_back(tail);
    repeat ($urandom_range(20, 4)) void'(mix_plan(1, 1));
    clear_queue_ahead(plans.size() - 1);
    fork
      begin
        fork
          watch_descriptor_queue();
          mix_ready_phases();
        join_none
        env.run(plans);
        disable fork;
      end
    join
    plans.delete();
    mix_drain();
    env.check_registers();
  end
  figure("resets", $sformatf(
         "%0d mid-burst, %0d in a long burst, %0d with descriptors queued, %0d at random; %0d tails",
         mix_resets[MixResetMidBurst],
         mix_resets[MixResetLongDrop],
         mix_resets[MixResetQueued],
         mix_resets[MixResetAnytime],
         mix_tails
         ));
  figure("reset_phases", $sformatf(
         "%0d while receiving, %0d while draining, %0d idle; %0d of %0d points reached",
         mix_phases[ResetReceiving],
         mix_phases[ResetDraining],
         mix_phases[ResetIdle],
         mix_reset_fired.sum(),
         rounds
         ));
  figure("cycles", $sformatf("%0d", env.cycle));
endtask

// ---------------------------------------------------------------------------

task automatic run_test(string name);
  case (name)
    "clean_fec": test_clean(1);
    "clean_nofec": test_clean(0);
    "lost": test_lost();
    "missed": test_missed();
    "undescribed": test_undescribed();
    "truncated": test_truncated();
    "overlong": test_overlong();
    "fs_hec": test_fs_hec();
    "onu_mismatch": test_onu_mismatch();
    "dbru_crc": test_dbru_crc();
    "bip": test_bip();
    "cw_failed": test_cw_failed();
    "xgem_hec": test_xgem_hec();
    "pli_overrun": test_pli_overrun();
    "short_remainder": test_short_remainder();
    "idle_frames": test_idle_frames();
    "ploam_full": test_ploam_full();
    "desc_full": test_desc_full();
    "long_burst": test_long_burst(0);
    "long_burst_fec": test_long_burst(1);
    "long_burst_random": test_long_burst_random(400);
    "long_burst_corners": test_long_burst_corners();
    "review_u1": test_review_u1();
    "review_u2": test_review_u2();
    "review_u3": test_review_u3();
    "review_u4": test_review_u4();
    "review_nocodeword": test_review_nocodeword();
    "review_cut_train": test_review_cut_train();
    "review_stall_ring": test_review_stall_ring();
    "review_token_storm": test_review_token_storm();
    "review_bip_cut": test_review_bip_cut();
    "review_mismatch_cut": test_review_mismatch_cut();
    "review_record_bound": test_review_record_bound();
    "random": test_random(2000);
    "random_short": test_random(300);
    "reset_mid_burst": test_reset_mid_burst();
    "reset_mid_traffic": test_reset_mid_traffic();
    "reset_first_cycle": test_reset_first_cycle();
    "regs": test_regs();
    "latency": test_latency();
    "counters_live": test_counters_live();
    "disable": test_disable();
    "key_compare": test_key_compare();
    "many_allocs": test_many_allocs();
    "onu_live": test_onu_live();
    "ploam_cut": test_ploam_cut();
    "cover_corners": test_cover_corners();
    "race_counter_clear": test_race_counter_clear();
    "race_irq_clear": test_race_irq_clear();
    "race_excess_words": test_race_excess_words();
    "race_irq_undescribed": test_race_irq_undescribed();
    "counter_saturation": test_counter_saturation();
    "mix_long_regs": test_mix_long_regs(4, 120);
    "mix_reset": test_mix_reset(16);
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
