// Unit test of olv_seq: directed phase sequences, then random traffic against a reference model

module tb;
  import olv_pkg::*;

  localparam olv_config_t Config = '{
      num_tcont: 16,
      num_onu: 4,
      frame_words: 38880,
      num_profile: 4,
      cmd_depth: 4,
      hint_depth: 2,
      quiet_depth: 4,
      ploam_depth: 8,
      max_rounds: 4,
      build: BuildSr
  };

  localparam int unsigned RandomCycles = 300000;
  localparam int unsigned WaitLimit = 2000;
  localparam int unsigned CycleMax = (1 << CycleW) - 1;
  localparam phase_e EarlyPhases[7] = '{
      PhDrain,
      PhCommit,
      PhFixed,
      PhAssured,
      PhSurplus,
      PhPack,
      PhFallback
  };

  logic                     clk;
  logic                     rst_n;
  logic                     fs_strobe;
  logic        [FrameW-1:0] fs_frame;
  logic                     init_done;
  logic                     cfg_drained;
  logic                     hint_drained;
  logic                     commit_pending;
  logic                     commit_done;
  logic                     sweep_done;
  logic                     surplus_done;
  logic                     map_complete;
  logic                     deadline_hit;
  phase_e                   phase;
  logic                     phase_start;
  logic                     strobe;
  logic                     abandon;
  logic                     intake_en;
  logic        [FrameW-1:0] frame;
  map_status_e              last_map;
  pass_ctx_t                pass_ctx;
  logic        [CycleW-1:0] cycle;

  olv_seq #(
      .Config(Config)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .fs_strobe     (fs_strobe),
      .fs_frame      (fs_frame),
      .init_done     (init_done),
      .cfg_drained   (cfg_drained),
      .hint_drained  (hint_drained),
      .commit_pending(commit_pending),
      .commit_done   (commit_done),
      .sweep_done    (sweep_done),
      .surplus_done  (surplus_done),
      .map_complete  (map_complete),
      .deadline_hit  (deadline_hit),
      .phase         (phase),
      .phase_start   (phase_start),
      .strobe        (strobe),
      .abandon       (abandon),
      .intake_en     (intake_en),
      .frame         (frame),
      .last_map      (last_map),
      .pass_ctx      (pass_ctx),
      .cycle         (cycle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned errors;
  int unsigned checks;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $error("%0t: %s", $time, what);
    end
  endtask

  // Unit stand-ins
  //
  // Each answers its phase's start pulse with a done pulse a few cycles later. The commit sweep
  // ignores abandon, as a commit is never applied in part; every other unit drops its work.
  bit          random_mode;
  int unsigned unit_delay;
  int unsigned init_delay;
  int unsigned init_left;
  int unsigned commit_left;
  int unsigned sweep_left;
  int unsigned surplus_left;
  int unsigned pack_left;

  function automatic int unsigned next_delay();
    return random_mode ? $urandom_range(12, 1) : unit_delay;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      init_left <= init_delay;
      commit_done <= 1'b0;
      sweep_done <= 1'b0;
      surplus_done <= 1'b0;
      map_complete <= 1'b0;
      commit_left <= 0;
      sweep_left <= 0;
      surplus_left <= 0;
      pack_left <= 0;
    end else begin
      commit_done  <= 1'b0;
      sweep_done   <= 1'b0;
      surplus_done <= 1'b0;
      map_complete <= 1'b0;

      if (init_left > 1) init_left <= init_left - 1;
      else init_done <= 1'b1;

      if (phase_start && phase == PhCommit) begin
        commit_left <= next_delay();
      end else if (commit_left > 0) begin
        commit_done <= (commit_left == 1);
        commit_left <= commit_left - 1;
      end

      if (abandon) begin
        sweep_left <= 0;
      end else if (phase_start && phase inside {PhFixed, PhAssured}) begin
        sweep_left <= next_delay();
      end else if (sweep_left > 0) begin
        sweep_done <= (sweep_left == 1);
        sweep_left <= sweep_left - 1;
      end

      if (abandon) begin
        surplus_left <= 0;
      end else if (phase_start && phase == PhSurplus) begin
        surplus_left <= next_delay();
      end else if (surplus_left > 0) begin
        surplus_done <= (surplus_left == 1);
        surplus_left <= surplus_left - 1;
      end

      if (abandon) begin
        pack_left <= 0;
      end else if (phase_start && phase inside {PhPack, PhFallback}) begin
        pack_left <= next_delay();
      end else if (pack_left > 0) begin
        map_complete <= (pack_left == 1);
        pack_left <= pack_left - 1;
      end
    end
  end

  // Reference model, stepped on the inputs sampled at each edge
  phase_e                   m_phase;
  phase_e                   m_target;
  logic                     m_start;
  logic                     m_hold;
  logic                     m_abandon;
  logic                     m_lost;
  logic                     m_restart;
  logic                     m_strobe;
  logic                     m_seen;
  map_status_e              m_outcome;
  map_status_e              m_last_map;
  logic        [FrameW-1:0] m_frame;
  int unsigned              m_cycle;

  task automatic model_reset();
    m_phase = PhInit;
    m_target = PhIdle;
    m_start = 1'b1;
    m_hold = 1'b0;
    m_abandon = 1'b0;
    m_lost = 1'b0;
    m_restart = 1'b0;
    m_strobe = 1'b0;
    m_seen = 1'b0;
    m_outcome = MapNone;
    m_last_map = MapNone;
    m_frame = '0;
    m_cycle = 0;
  endtask

  task automatic enter(input phase_e next);
    m_phase = next;
    m_start = 1'b1;
  endtask

  task automatic model_step();
    bit     accepted;
    bit     was_hold;
    bit     was_start;
    bit     lost_now;
    bit     fall_back;
    phase_e now;

    accepted = fs_strobe && init_done;
    was_hold = m_hold;
    was_start = m_start;
    now = m_phase;
    lost_now = m_lost || (deadline_hit &&
        (was_hold ? (m_target == PhDrain) : (now inside {PhDrain, PhCommit, PhFixed})));
    fall_back = deadline_hit && !was_hold && (now inside {PhAssured, PhSurplus, PhPack});

    m_start = 1'b0;
    m_abandon = 1'b0;
    m_hold = 1'b0;
    m_strobe = accepted;
    m_lost = lost_now;

    // A strobe outranks every other event of its cycle
    if (accepted) begin
      m_seen = 1'b1;
      m_last_map = m_outcome;
      m_outcome = MapNone;
      m_lost = 1'b0;
      m_frame = fs_frame;
      m_cycle = 1;
      if (now inside {PhInit, PhIdle, PhDone}) begin
        enter(PhDrain);
        m_restart = 1'b0;
      end else if (now == PhCommit && !was_hold && !commit_done) begin
        m_abandon = 1'b1;
        m_restart = 1'b1;
      end else begin
        m_abandon = 1'b1;
        m_hold = 1'b1;
        m_target = PhDrain;
        m_restart = 1'b0;
      end
      return;
    end

    if (m_cycle < CycleMax) m_cycle++;

    if (was_hold) begin
      enter(m_target);
      return;
    end

    if (fall_back && !(now == PhPack && map_complete)) begin
      m_abandon = 1'b1;
      m_hold = 1'b1;
      m_target = PhFallback;
      return;
    end

    case (now)
      PhInit: if (init_done) enter(PhIdle);
      PhDrain: begin
        if (!was_start && cfg_drained && hint_drained) begin
          if (commit_pending) enter(PhCommit);
          else enter(PhFixed);
        end
      end
      PhCommit: begin
        if (commit_done) begin
          if (m_restart) enter(PhDrain);
          else enter(PhFixed);
          m_restart = 1'b0;
        end
      end
      PhFixed: if (sweep_done) enter(lost_now ? PhDone : PhAssured);
      PhAssured: if (sweep_done) enter(PhSurplus);
      PhSurplus: if (surplus_done) enter(PhPack);
      PhPack: begin
        if (map_complete) begin
          enter(PhDone);
          m_outcome = MapNormal;
        end
      end
      PhFallback: begin
        if (map_complete) begin
          enter(PhDone);
          m_outcome = MapFallback;
        end
      end
      default: ;
    endcase
  endtask

  // The cycle count is combinational on the strobe, so it is checked at the edge
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      check(32'(cycle) == ((fs_strobe && init_done) ? 0 : m_cycle), "cycle");
      model_step();
    end
  end

  // Coverage of the random run
  int unsigned abandons;
  int unsigned resets;
  int unsigned strobe_phase  [phase_e];
  int unsigned deadline_phase[phase_e];

  always @(posedge clk) begin
    if (rst_n) begin
      if (abandon) abandons++;
      if (fs_strobe && init_done) strobe_phase[phase]++;
      if (deadline_hit) deadline_phase[phase]++;
    end
  end

  // Compares the registered outputs, records the phase trace and ends the one-cycle inputs; a
  // caller sets the inputs for the next edge after it returns
  phase_e trace[$];

  task automatic tick();
    @(negedge clk);
    if (rst_n) begin
      check(phase == m_phase, $sformatf("phase %s, model %s", phase.name(), m_phase.name()));
      check(phase_start == m_start, "phase_start");
      check(strobe == m_strobe, "strobe");
      check(abandon == m_abandon, "abandon");
      check(intake_en == m_seen, "intake_en");
      check(frame == m_frame, "frame");
      check(last_map == m_last_map, "last_map");
      check(pass_ctx.frame == m_frame[TagW-1:0] && pass_ctx.last_map == m_last_map, "pass_ctx");
      if (phase_start) trace.push_back(phase);
    end
    fs_strobe = 1'b0;
    fs_frame = FrameW'($urandom());
    deadline_hit = 1'b0;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) tick();
  endtask

  task automatic wait_phase(input phase_e target);
    int unsigned waited;
    waited = 0;
    while (phase != target) begin
      tick();
      waited++;
      if (waited > WaitLimit) begin
        $fatal(1, "no phase %s after %0d cycles", target.name(), WaitLimit);
      end
    end
  endtask

  task automatic block_reset();
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
  endtask

  // Both return in the cycle after the input pulse
  task automatic send_strobe(input logic [FrameW-1:0] number);
    fs_strobe = 1'b1;
    fs_frame  = number;
    tick();
  endtask

  task automatic send_deadline();
    deadline_hit = 1'b1;
    tick();
  endtask

  // Leaves the block in PhDone after one normal pass
  task automatic start_clean(input logic [FrameW-1:0] number);
    block_reset();
    wait_phase(PhIdle);
    send_strobe(number);
    wait_phase(PhDone);
  endtask

  function automatic string trace_text(input phase_e list[$]);
    string text;
    text = "";
    foreach (list[index]) text = {text, " ", list[index].name()};
    return text;
  endfunction

  task automatic expect_trace(input string name, input phase_e expected[$]);
    check(trace == expected, $sformatf(
          "%s: phases%s, expected%s", name, trace_text(trace), trace_text(expected)));
  endtask

  // Directed cases
  task automatic case_strobe_in_init();
    init_delay = 40;
    rst_n = 1'b0;
    idle(3);
    trace.delete();
    rst_n = 1'b1;
    for (int unsigned index = 0; index < 5; index++) begin
      send_strobe(FrameW'(16'h0500 + index));
      idle(3);
      check(phase == PhInit && !strobe && !intake_en && frame == '0, "strobe during init");
    end
    wait_phase(PhIdle);
    expect_trace("init", '{PhIdle});
    send_strobe(16'h0600);
    check(frame == 16'h0600 && intake_en && last_map == MapNone, "first strobe after init");
    init_delay = 5;
  endtask

  task automatic case_order(input bit with_commit);
    string name;
    name = with_commit ? "order with commit" : "order without commit";
    start_clean(16'h0100);
    commit_pending = with_commit;
    trace.delete();
    abandons = 0;
    send_strobe(16'h0101);
    check(last_map == MapNormal && frame == 16'h0101, {name, ": outcome of the previous map"});
    if (with_commit) wait_phase(PhCommit);
    commit_pending = 1'b0;
    wait_phase(PhDone);
    if (with_commit) begin
      expect_trace(name, '{PhDrain, PhCommit, PhFixed, PhAssured, PhSurplus, PhPack, PhDone});
    end else begin
      expect_trace(name, '{PhDrain, PhFixed, PhAssured, PhSurplus, PhPack, PhDone});
    end
    check(abandons == 0, {name, ": no abandon"});
    send_strobe(16'h0102);
    check(last_map == MapNormal && pass_ctx.frame == 8'h02, {name, ": next pass context"});
  endtask

  // Deadline while drain, commit or the fixed sweep runs: the work ends, no map follows
  task automatic case_deadline_early(input phase_e where, input bit with_commit);
    string name;
    name = $sformatf("deadline in %s%s", where.name(), with_commit ? " with commit" : "");
    start_clean(16'h0200);
    commit_pending = with_commit;
    if (where == PhDrain) cfg_drained = 1'b0;
    trace.delete();
    abandons = 0;
    send_strobe(16'h0201);
    wait_phase(where);
    idle(1);
    send_deadline();
    cfg_drained = 1'b1;
    if (with_commit) wait_phase(PhCommit);
    commit_pending = 1'b0;
    wait_phase(PhDone);
    idle(20);
    // The fixed sweep still runs after a deadline in the drain or commit phase
    if (with_commit) begin
      expect_trace(name, '{PhDrain, PhCommit, PhFixed, PhDone});
    end else begin
      expect_trace(name, '{PhDrain, PhFixed, PhDone});
    end
    check(abandons == 0, {name, ": no abandon"});
    send_strobe(16'h0202);
    check(last_map == MapNone, {name, ": outcome none"});
  endtask

  // Deadline after the fixed sweep: abandon, then the fallback map
  task automatic case_deadline_late(input phase_e where);
    phase_e expected[$];
    string  name;
    name = $sformatf("deadline in %s", where.name());
    start_clean(16'h0300);
    trace.delete();
    abandons = 0;
    send_strobe(16'h0301);
    wait_phase(where);
    idle(1);
    send_deadline();
    check(abandon && phase == where && !phase_start, {name, ": abandon while the phase is held"});
    tick();
    check(phase == PhFallback && phase_start, {name, ": fallback starts"});
    wait_phase(PhDone);
    expected = '{PhDrain, PhFixed, PhAssured};
    if (where != PhAssured) expected.push_back(PhSurplus);
    if (where == PhPack) expected.push_back(PhPack);
    expected.push_back(PhFallback);
    expected.push_back(PhDone);
    expect_trace(name, expected);
    check(abandons == 1, {name, ": one abandon"});
    send_strobe(16'h0302);
    check(last_map == MapFallback, {name, ": outcome fallback"});
  endtask

  // Strobe before map_done
  task automatic case_early_strobe(input phase_e where);
    string name;
    bit    finished;
    name = $sformatf("early strobe in %s", where.name());
    start_clean(16'h0400);
    commit_pending = (where == PhCommit);
    abandons = 0;
    send_strobe(16'h0401);
    if (where == PhFallback) begin
      wait_phase(PhAssured);
      idle(1);
      send_deadline();
    end
    wait_phase(where);
    commit_pending = 1'b0;
    idle(1);
    check(phase == where, {name, ": still in the phase"});
    trace.delete();
    send_strobe(16'h0402);
    check(strobe && abandon, {name, ": abandon with the strobe pulse"});
    check(frame == 16'h0402 && last_map == MapNone, {name, ": new frame, outcome none"});
    if (where == PhCommit) begin
      finished = 1'b0;
      while (phase == PhCommit) begin
        finished = finished || commit_done;
        tick();
      end
      check(finished, {name, ": commit sweep finished before the new drain"});
    end
    wait_phase(PhDone);
    expect_trace(name, '{PhDrain, PhFixed, PhAssured, PhSurplus, PhPack, PhDone});
    check(abandons == ((where == PhFallback) ? 2 : 1), {name, ": abandon count"});
  endtask

  task automatic case_reload_after_reset();
    start_clean(16'h1234);
    send_strobe(16'h1235);
    check(frame == 16'h1235, "frame before the block reset");
    block_reset();
    check(frame == 16'h0000 && !intake_en, "frame and intake after the block reset");
    wait_phase(PhIdle);
    send_strobe(16'hbeef);
    check(frame == 16'hbeef && intake_en && last_map == MapNone, "frame loaded after reset");
  endtask

  // Random traffic
  task automatic run_random();
    int unsigned gap;
    random_mode = 1'b1;
    gap = 0;
    for (int unsigned index = 0; index < RandomCycles; index++) begin
      cfg_drained = ($urandom_range(99) < 70);
      hint_drained = ($urandom_range(99) < 80);
      commit_pending = ($urandom_range(99) < 30);
      deadline_hit = ($urandom_range(99) < 3);
      if (gap == 0 || $urandom_range(99) == 0) begin
        fs_strobe = 1'b1;
        fs_frame = ($urandom_range(99) < 95) ? frame + 1'b1 : FrameW'($urandom());
        gap = ($urandom_range(99) < 20) ? $urandom_range(6, 1) : $urandom_range(90, 10);
      end else begin
        gap--;
      end
      if ($urandom_range(19999) == 0) begin
        init_delay = $urandom_range(30, 1);
        resets++;
        block_reset();
      end
      tick();
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    abandons = 0;
    resets = 0;
    random_mode = 1'b0;
    unit_delay = 6;
    init_delay = 5;
    rst_n = 1'b0;
    fs_strobe = 1'b0;
    fs_frame = '0;
    deadline_hit = 1'b0;
    cfg_drained = 1'b1;
    hint_drained = 1'b1;
    commit_pending = 1'b0;

    case_strobe_in_init();
    case_order(1'b0);
    case_order(1'b1);
    case_deadline_early(PhDrain, 1'b0);
    case_deadline_early(PhDrain, 1'b1);
    case_deadline_early(PhCommit, 1'b1);
    case_deadline_early(PhFixed, 1'b0);
    case_deadline_late(PhAssured);
    case_deadline_late(PhSurplus);
    case_deadline_late(PhPack);
    foreach (EarlyPhases[index]) case_early_strobe(EarlyPhases[index]);
    case_reload_after_reset();

    strobe_phase.delete();
    abandons = 0;
    deadline_phase.delete();
    run_random();

    // Every phase but init must have met a strobe and a deadline in the random run
    for (int unsigned index = 0; index <= PhDone; index++) begin
      if (phase_e'(index) != PhInit) begin
        check(strobe_phase.exists(phase_e'(index)), $sformatf(
              "random run: no strobe in %s", phase_e'(index)));
        check(deadline_phase.exists(phase_e'(index)), $sformatf(
              "random run: no deadline in %s", phase_e'(index)));
      end
    end

    if (errors == 0) begin
      $display("seq: %0d checks passed; random run: %0d abandons, %0d resets", checks, abandons,
               resets);
      $display("PASS");
    end else begin
      $error("seq: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
