// Intake against the fallback map, and quiet-request floods, included in module tb

// Fallback map under the intake limit

localparam int IntakeReadyLag = 10;
localparam int IntakeOverhead = 20;
localparam int IntakeRate = 4;
localparam int IntakeMaxWords = 100;
localparam int IntakeHintGuard = 16;

int intake_hints_offered;

// Report-sourced T-CONTs take the lower half of the slots
function automatic bit intake_report(int alloc_id);
  return alloc_id < env.cfg.num_tcont / 2;
endfunction

// 2N records one a cycle from cycle `first` of the frame `frame` that starts at `strobe`. Every
// T-CONT has one for the upstream frame before and then one for this frame, with a DBRu when it
// is report-sourced.
function automatic void intake_records(int frame, longint strobe, int first);
  int count = env.cfg.num_tcont;
  for (int index = 0; index < TrafficRecordsPerSlot * count; index++) begin
    int alloc_id = index % count;
    int upstream = (index < count) ? (frame + 65535) % 65536 : frame;
    env.inject_status(alloc_id, upstream, intake_report(alloc_id), 100 + alloc_id % 400, 0,
                      IntakeRate, int'(strobe + first + index - env.now));
  end
endfunction

// Up to 3N hints offered from cycle `first` on, one a cycle as hint_ready takes them, for the
// three maps ahead. Hints not yet offered shortly before the frame ends are withdrawn, so the
// frame takes no more than 3N.
task automatic intake_hints(longint strobe, int first);
  int count = env.cfg.num_tcont;
  int total = TrafficHintsPerSlot * count;
  intake_hints_offered = 0;
  meet_until(strobe + first - 2);
  for (int index = 0; index < total; index++) begin
    int alloc_id = index % count;
    int offset = 2 + index / count;
    env.hint(alloc_id, offset, 64 + (alloc_id * 7 + offset * 13) % 512);
  end
  meet_after(strobe + env.cfg.frame_words - IntakeHintGuard);
  intake_hints_offered = total - env.du.pending.size();
  env.du.pending.delete();
endtask

// Every ONU active, N T-CONTs of fixed and assured rate 4 and maximum 100 on ONU (slot mod the
// ONU count), half report-sourced. The fallback map of the frame after the committing pass must
// end before the next strobe, with rec_ready low up to cycle D+10 and 2N status records (and in
// the co build with +hints up to 3N hints) from cycle D on. The plusarg +deadline=N sets D.
task automatic test_fallback_intake();
  int count = env.cfg.num_tcont;
  int deadline;
  bit with_hints;
  longint strobe;
  int frame;
  int expected_records;
  int compared_before;
  int sent;
  int records;
  int hints;
  olv_map_result map;

  if (!$value$plusargs("deadline=%d", deadline)) begin
    deadline = DeadlineLimit * env.cfg.frame_words / 38880;
  end
  with_hints = env.cfg.co && $test$plusargs("hints");
  env.cfg.watchdog_cycles = 24 * longint'(env.cfg.frame_words);
  env.start();

  // Population and the deadline
  for (int profile = 0; profile < env.cfg.num_profile; profile++) begin
    env.profile_set(profile, IntakeOverhead);
  end
  for (int onu = 0; onu < env.cfg.num_onu; onu++) env.onu_set(onu, onu % env.cfg.num_profile, 1);
  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    env.tcont_set(alloc_id, alloc_id % env.cfg.num_onu, intake_report(alloc_id
                  ) ? SourceReport : SourceFixed, IntakeRate << 8, IntakeRate << 8, IntakeMaxWords,
                  1, env.cfg.co);
    meet_mute(alloc_id);
  end
  env.param_set(ParamDeadline, deadline);
  env.commit();

  // The committing pass and its normal map
  env.run_frames(1);
  env.wait_map_done();
  env.check(env.open_map.status == 1 && env.open_map.done_cycle >= 0, $sformatf(
            "the committing pass of frame %0d has no normal map (outcome %0d)",
            env.open_map.frame,
            env.open_map.status
            ));

  // Intake of the measured frame
  strobe = env.downstream.next_strobe;
  frame  = (env.current_frame() + 1) % 65536;
  env.check(strobe - env.now > 16, "no room to place the measured frame's traffic");
  env.cfg.ready_percent = 0;
  intake_records(frame, strobe, deadline);
  traffic_counting = 1;
  fork
    traffic_count();
  join_none
  if (with_hints) begin
    fork
      intake_hints(strobe, deadline);
    join_none
  end
  meet_until(strobe + 1);
  expected_records = env.expected_fallback.size();
  compared_before  = env.maps_compared;
  env.check(
      expected_records == count, $sformatf(
      "the model's fallback map has %0d records, the population gives %0d", expected_records, count
      ));

  // rec_ready rises in cycle D+10
  meet_until(strobe + deadline + IntakeReadyLag - 2);
  env.cfg.ready_percent = 100;
  meet_until(strobe + env.cfg.frame_words - 1);
  sent = (env.open_map.done_cycle >= 0) ? env.open_map.records.size() :
      env.downstream.collected.size();
  env.run_frames(1);

  map = env.maps[$];
  env.check(map.frame == frame, $sformatf(
            "measured frame %0d, map of frame %0d closed", frame, map.frame));
  env.check(map.abort_cycles.size() == 1 && map.abort_cycles[0] == deadline + 1, $sformatf(
            "frame %0d: no deadline abort in cycle %0d", frame, deadline + 1));
  env.check(map.predictable, $sformatf("frame %0d: the model cannot predict the map", frame));
  if (map.status == 2) begin
    env.check(env.maps_compared == compared_before + 1, $sformatf(
              "frame %0d: the fallback map was not compared with the model", frame));
  end else begin
    env.error($sformatf(
              "frame %0d: no fallback map_done before the strobe, %0d of %0d records sent, outcome %0d",
              frame,
              sent,
              expected_records,
              map.status
              ));
  end

  // The frame's intake, once it is over
  traffic_counting = 0;
  records = traffic_records_in.exists(frame) ? traffic_records_in[frame] : 0;
  hints = traffic_hints_in.exists(frame) ? traffic_hints_in[frame] : 0;
  env.check(records == TrafficRecordsPerSlot * count, $sformatf(
            "frame %0d accepted %0d status records, sent %0d",
            frame,
            records,
            TrafficRecordsPerSlot * count
            ));
  env.check(hints <= TrafficHintsPerSlot * count, $sformatf(
            "frame %0d accepted %0d hints, more than %0d", frame, hints, TrafficHintsPerSlot * count
            ));

  if (map.status == 2) begin
    $display(
        "FIGURE fallback_intake: deadline %0d, %0d status records and %0d hints from cycle %0d, fallback map of %0d records ends in cycle %0d, %0d cycles before the strobe",
        deadline, records, hints, deadline, map.records.size(), map.done_cycle,
        env.cfg.frame_words - map.done_cycle);
  end else begin
    $display(
        "FIGURE fallback_intake: deadline %0d, %0d status records and %0d hints from cycle %0d, no fallback map_done before the strobe, %0d of %0d records sent",
        deadline, records, hints, deadline, sent, expected_records);
  end
  if (with_hints) begin
    $display("FIGURE fallback_intake: %0d hints offered after the deadline, %0d taken in the frame",
             intake_hints_offered, hints);
  end
  env.run_frames(2);
  env.check_counters();
endtask

// Quiet-request floods

localparam int FloodBursts = 6;
localparam int FloodPortFewest = 60;
localparam int FloodPortMost = 120;
localparam int FloodSettle = 16;
localparam int FloodStrobeGuard = 16;
localparam int FloodRaceSteps = 10;
localparam int FloodOffsetMost = 15;
localparam int FloodWindowMost = 600;

typedef enum int {
  FloodTooLate,
  FloodMalformed,
  FloodLegal
} flood_kind_e;

int flood_port_requests = 0;
int flood_apb_taken = 0;
int flood_apb_refused = 0;
int flood_port_accepted = 0;
bit flood_watching = 0;

// Windows the port's requests were given
task automatic flood_watch();
  while (flood_watching) begin
    @(posedge env.vif.clk);
    if (env.vif.qw_rsp_valid === 1'b1 && env.vif.qw_rsp_status == QuietAccepted) begin
      flood_port_accepted++;
    end
  end
endtask

// Offset and words of one request of a kind
function automatic void flood_fields(flood_kind_e kind, output int offset, output int words);
  case (kind)
    FloodTooLate: begin
      offset = $urandom_range(1, 0);
      words  = $urandom_range(WordMax, 0);
    end
    FloodMalformed: begin
      offset = $urandom_range(FloodOffsetMost, 2);
      words  = 0;
    end
    default: begin
      offset = $urandom_range(3, 2);
      words  = $urandom_range(FloodWindowMost, 16);
    end
  endcase
endfunction

function automatic flood_kind_e flood_rejected_kind();
  return ($urandom_range(1, 0) == 0) ? FloodTooLate : FloodMalformed;
endfunction

// Whether a strobe comes in the few cycles after `access`, in which the block may still be
// judging an APB request of that cycle
function automatic bit flood_near_strobe(longint access);
  for (int ahead = 0; ahead < 2; ahead++) begin
    longint strobe = env.downstream.next_strobe + ahead * env.cfg.frame_words;
    if (strobe > access && strobe - access <= FloodStrobeGuard) return 1;
  end
  return 0;
endfunction

// An APB write queued behind any other
function automatic olv_apb_item flood_apb_item(int unsigned addr, int unsigned data);
  olv_apb_item item;
  item = new();
  item.write = 1;
  item.addr = addr;
  item.wdata = data;
  env.apb.pending.push_back(item);
  return item;
endfunction

// One burst from cycle `start`: port requests on consecutive cycles and QUIET_REQ writes back to
// back. Without `mixed` the port asks too late and every APB write is malformed. With `mixed`,
// legal requests come from the port in the burst's first half and from APB in its second half,
// so that the answer of an APB request never depends on the cycle in which the block judges it
// (the port asks only too late or malformed there). For the same reason an APB request is legal
// only where its access phase is not just before a strobe.
task automatic flood_burst(longint start, bit mixed, string label);
  int port_count = $urandom_range(FloodPortMost, FloodPortFewest);
  int apb_count = port_count / 2;
  int legal_until = port_count / 2;
  olv_apb_item items[$];
  int taken = 0;
  int unsigned value;
  int expected;

  // APB writes, the first access phase in cycle `start`
  meet_until(start - 3);
  for (int index = 0; index < apb_count; index++) begin
    flood_kind_e kind;
    int offset;
    int words;
    longint access = start + 2 * index;
    kind = mixed ? flood_kind_e'($urandom_range(2, 0)) : FloodMalformed;
    if (kind == FloodLegal && (2 * index < legal_until || flood_near_strobe(access))) begin
      kind = flood_rejected_kind();
    end
    flood_fields(kind, offset, words);
    items.push_back(flood_apb_item(RegQuietReq, (offset & 'hF) | (words << 16)));
  end

  // Port requests, the first handshake in cycle `start`
  meet_until(start - 2);
  if (env.activation.busy || env.activation.pending.size() > 0) begin
    env.error($sformatf("%s: activation manager busy at the burst", label));
  end
  for (int index = 0; index < port_count; index++) begin
    flood_kind_e kind;
    int offset;
    int words;
    kind = FloodTooLate;
    if (mixed) begin
      kind = flood_kind_e'($urandom_range(2, 0));
      if (kind == FloodLegal && index >= legal_until) kind = flood_rejected_kind();
    end
    flood_fields(kind, offset, words);
    env.quiet_port(offset, words);
  end
  flood_port_requests += port_count;

  // Both sources at full rate
  while (env.activation.busy || env.activation.pending.size() > 0) @(negedge env.vif.clk);
  env.check(env.quiet_port_done == start + port_count - 1, $sformatf(
            "%s: %0d port requests from cycle %0d, the last taken in cycle %0d",
            label,
            port_count,
            start,
            env.quiet_port_done
            ));
  foreach (items[index]) begin
    while (!items[index].done) @(negedge env.vif.clk);
    env.check(items[index].done_cycle == start + 2 * index, $sformatf(
              "%s: QUIET_REQ write %0d completed in cycle %0d, planned for %0d",
              label,
              index,
              items[index].done_cycle,
              start + 2 * index
              ));
    if (items[index].pslverr) flood_apb_refused++;
    else taken++;
  end
  flood_apb_taken += taken;

  // Answers and the count once the burst is over
  env.wait_cycles(FloodSettle);
  env.read(RegQuietResult, value);
  env.check(value[2] == 0, $sformatf("%s: QUIET_RESULT busy after the burst", label));
  if (taken > 0) begin
    env.check(value[1:0] == env.apb_quiet_expected, $sformatf(
              "%s: QUIET_RESULT %0d, expected %0d", label, value[1:0], env.apb_quiet_expected));
  end
  env.read(RegCounter0 + 4 * CntQuietReject, value);
  expected = env.counted(CntQuietReject) - env.counter_base[CntQuietReject];
  if (expected > WordMax) expected = WordMax;
  env.check(value == expected, $sformatf(
            "%s: QUIET_REJECT %0d, expected %0d after %0d port requests and %0d APB requests",
            label,
            value,
            expected,
            port_count,
            taken
            ));
  env.read(RegIrqStatus, value);
  env.check(value[CntQuietReject], $sformatf(
            "%s: IRQ_STATUS 0x%03x without QUIET_REJECT", label, value));
  env.write(RegIrqStatus, 1 << CntQuietReject);
  if (env.verbose) begin
    $display("[%0d] %s: %0d port requests and %0d QUIET_REQ writes (%0d taken) from cycle %0d",
             env.now, label, port_count, apb_count, taken, start);
  end
endtask

// A clearing write to QUIET_REJECT whose access phase comes `step` cycles after the earliest one
// that can follow a malformed QUIET_REQ, alone or with a port request refused in its own cycle.
// Returns what QUIET_REJECT reads afterwards.
task automatic flood_race_trial(int step, bit with_port, output int unsigned value);
  olv_apb_item request;
  olv_apb_item clear;
  longint access;
  longint clear_access;
  string label;
  label = $sformatf(
      "clear %0d cycles after the QUIET_REQ%s",
      2 + step,
      with_port ? ", port request in its cycle" : ""
  );
  while (env.downstream.next_strobe - env.now < 64) @(negedge env.vif.clk);
  access = env.now + 3;
  clear_access = access + 2 + step;
  request = meet_apb_post(RegQuietReq, 2);
  if (step == 0) begin
    clear = flood_apb_item(RegCounter0 + 4 * CntQuietReject, 0);
  end else begin
    meet_until(clear_access - 3);
    clear = meet_apb_post(RegCounter0 + 4 * CntQuietReject, 0);
  end
  if (with_port) begin
    meet_until(clear_access - 2);
    meet_quiet_port_post(0, 100);
    meet_quiet_port_wait(clear_access, label);
  end
  meet_apb_wait(request, access);
  meet_apb_wait(clear, clear_access);
  env.check(!request.pslverr, $sformatf("%s: PSLVERR on the QUIET_REQ", label));
  env.wait_cycles(FloodSettle);
  env.read(RegCounter0 + 4 * CntQuietReject, value);

  // A clean clear, so that the testbench counts from zero again
  env.write(RegCounter0 + 4 * CntQuietReject, 0);
  env.wait_cycles(4);
endtask

// Whatever the cycle in which the block counts the APB rejection, the port's rejection in the
// clear's own cycle must add exactly one to what the same clear leaves without it
task automatic flood_race();
  int unsigned alone[FloodRaceSteps];
  int unsigned paired[FloodRaceSteps];
  int counted_until = -1;
  env.wait_quiet_point();
  env.release_inputs();
  for (int step = 0; step < FloodRaceSteps; step++) begin
    flood_race_trial(step, 0, alone[step]);
    flood_race_trial(step, 1, paired[step]);
  end
  for (int step = 0; step < FloodRaceSteps; step++) begin
    env.check(alone[step] <= 1, $sformatf(
              "clear %0d cycles after one malformed QUIET_REQ leaves QUIET_REJECT at %0d",
              2 + step,
              alone[step]
              ));
    env.check(paired[step] == alone[step] + 1, $sformatf(
              "clear %0d cycles after a malformed QUIET_REQ, with a port rejection in its cycle, leaves QUIET_REJECT at %0d, without the port request at %0d",
              2 + step,
              paired[step],
              alone[step]
              ));
    if (step > 0) begin
      env.check(alone[step] <= alone[step-1], $sformatf(
                "QUIET_REJECT %0d after a clear %0d cycles after the request, %0d after one a cycle earlier",
                alone[step],
                2 + step,
                alone[step-1]
                ));
    end
    if (alone[step] == 1) counted_until = 2 + step;
  end
  if (counted_until < 0) begin
    $display(
        "FIGURE quiet_reject_flood: a clear 2 cycles after a malformed QUIET_REQ already removes its rejection");
  end else begin
    $display(
        "FIGURE quiet_reject_flood: a malformed QUIET_REQ's rejection outlives a clear up to %0d cycles after the request's access phase",
        counted_until);
  end
endtask

// Bursts of 60 to 120 port requests and as many QUIET_REQ writes as fit beside them, at random
// points of the frame and across strobes, then the counter-clear race. The plusarg +mixed lets
// both sources also ask for windows that the table can take, and +bursts=N sets the count.
task automatic test_quiet_reject_flood();
  int bursts;
  bit mixed;
  if (!$value$plusargs("bursts=%d", bursts)) bursts = FloodBursts;
  mixed = $test$plusargs("mixed");
  env.start();
  meet_base_provision();
  env.run_frames(3);
  flood_watching = 1;
  fork
    flood_watch();
  join_none

  for (int burst = 0; burst < bursts; burst++) begin
    longint start;
    bit across;
    string label;
    across = (burst % 3 == 1);
    if (env.downstream.next_strobe - env.now < FloodPortMost + 16) env.run_frames(1);
    if (across) begin
      start = env.downstream.next_strobe - $urandom_range(FloodPortFewest - 4, 4);
    end else begin
      start = env.downstream.next_strobe +
          $urandom_range(env.cfg.frame_words - 2 * FloodPortMost - FloodSettle - 64, 8);
    end
    label = $sformatf(
        "burst %0d from %0d cycles %s the strobe of cycle %0d",
        burst,
        across ? env.downstream.next_strobe - start : start - env.downstream.next_strobe,
        across ? "before" : "after",
        env.downstream.next_strobe
    );
    flood_burst(start, mixed, label);
  end
  flood_watching = 0;
  $display(
      "FIGURE quiet_reject_flood: %0d bursts, %0d port requests, %0d QUIET_REQ writes taken and %0d refused with PSLVERR, %0d windows accepted (%0d from the port), %0d rejections counted",
      bursts, flood_port_requests, flood_apb_taken, flood_apb_refused, env.windows.size(),
      flood_port_accepted, env.counted(CntQuietReject));
  env.check_counters();
  flood_race();
  env.check_counters();
  env.check_irq(0);
endtask

task automatic run_flood_test(string name, output bit matched);
  matched = 1;
  case (name)
    "fallback_intake": test_fallback_intake();
    "quiet_reject_flood": test_quiet_reject_flood();
    default: matched = 0;
  endcase
endtask
