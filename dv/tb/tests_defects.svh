// PLOAMu table under ONUs that open no burst, and resets of the block alone in the pack phase

// ONUs 0 to 7 serve the requests. The other eight ONUs (100 to 107, or 8 to 15 at small size)
// hold requests that can never open a burst.
function automatic int defects_served_onu(int index);
  return index;
endfunction

function automatic int defects_idle_onu(int index);
  return (env.cfg.num_onu > 107 ? 100 : 8) + index;
endfunction

// A PLOAM_REQ that must be taken
task automatic defects_ploam(int onu, string label);
  bit pslverr;
  env.reg_write(RegPloamReq, onu, pslverr);
  env.check(!pslverr, $sformatf(
            "%s: PLOAM_REQ for active ONU %0d in frame %0d completed with PSLVERR",
            label,
            onu,
            env.current_frame()
            ));
endtask

// How the eight idle ONUs come to open no burst
typedef enum int {
  IdleNoTcont,
  IdleInactive,
  IdleNeverGranted
} defects_idle_e;

// Eight requests for ONUs that open no burst, then one request for ONU (frame mod 8) after the
// map_done of each of 12 frames, each taken and carried by the next map
task automatic defects_ploam_jam(string label, defects_idle_e idle_kind);
  int onu_of[int];
  int profile_of[int];
  int asked[int];
  int frame;
  env.start();
  env.profile_set(0, 10);
  for (int index = 0; index < 8; index++) begin
    int served;
    int idle;
    served = defects_served_onu(index);
    idle   = defects_idle_onu(index);
    env.onu_set(served, 0, 1);
    env.onu_set(idle, 0, 1);
    env.tcont_set(served, served, SourceFixed, 2 << 8, 0, 2, 0);
    onu_of[served] = served;
    profile_of[served] = 0;
    if (idle_kind != IdleNoTcont) begin
      if (idle_kind == IdleNeverGranted) env.tcont_set(idle, idle, SourceFixed, 0, 0, 0, 0);
      else env.tcont_set(idle, idle, SourceFixed, 2 << 8, 0, 2, 0);
      onu_of[idle] = idle;
      profile_of[idle] = 0;
    end
  end
  env.commit();
  env.run_frames(2);

  // Frame n: the table fills with requests that open no burst
  env.wait_map_done();
  frame = env.current_frame();
  for (int index = 0; index < 8; index++) defects_ploam(defects_idle_onu(index), label);
  if (idle_kind == IdleInactive) begin
    for (int index = 0; index < 8; index++) env.onu_set(defects_idle_onu(index), 0, 0);
    env.commit();
  end
  env.check(env.current_frame() == frame, $sformatf(
            "%s: the requests and the commit spilled into frame %0d", label, env.current_frame()));

  // Frames n+1 to n+12
  for (int step = 1; step <= 12; step++) begin
    int onu;
    env.run_frames(1);
    env.wait_map_done();
    frame = env.current_frame();
    onu   = defects_served_onu(frame % 8);
    defects_ploam(onu, label);
    asked[frame] = onu;
  end
  env.run_frames(2);

  // A request written after map_done is carried by the map that the next pass builds
  foreach (asked[written]) begin
    olv_map_result map;
    map = review_map(written + 1);
    if (review_normal(map, label)) begin
      review_check_layout(map, onu_of, profile_of);
      env.check(review_ploam(map, onu_of, asked[written]) == 1, $sformatf(
                "%s: map %0d lacks the PLOAMu of ONU %0d requested in frame %0d",
                label,
                (written + 2) % 65536,
                asked[written],
                written
                ));
    end
  end
  env.check_counters();
endtask

task automatic test_ploam_inactive();
  defects_ploam_jam("ploam_inactive", IdleInactive);
endtask

task automatic test_ploam_no_tcont();
  defects_ploam_jam("ploam_no_tcont", IdleNoTcont);
endtask

// Active ONUs whose only T-CONT is fixed-sourced with a fixed rate and a maximum of 0
task automatic test_ploam_never_granted();
  defects_ploam_jam("ploam_never_granted", IdleNeverGranted);
endtask

// A PLOAM_REQ with the answer that the specification gives
task automatic defects_ploam_expect(int onu, bit refused, string label);
  bit pslverr;
  env.reg_write(RegPloamReq, onu, pslverr);
  env.check(pslverr == refused, $sformatf(
            "%s: PLOAM_REQ for ONU %0d in frame %0d: PSLVERR %b, expected %b",
            label,
            onu,
            env.current_frame(),
            pslverr,
            refused
            ));
endtask

// Requests of ONUs with no T-CONT are withdrawn by the pass they are pending for, unless written
// again after its strobe, and a pass that a strobe abandons in its fixed sweep leaves them to the
// next pass
task automatic test_ploam_withdraw_timing();
  int onu_of[int];
  int profile_of[int];
  int frame;
  olv_map_result map;
  string label = "ploam_withdraw_timing";
  env.cfg.strict_map_done = 0;
  env.start();
  env.profile_set(0, 10);
  for (int index = 0; index < 8; index++) begin
    env.onu_set(defects_served_onu(index), 0, 1);
    env.onu_set(defects_idle_onu(index), 0, 1);
    env.tcont_set(index, index, SourceFixed, 2 << 8, 0, 2, 0);
    onu_of[index] = index;
    profile_of[index] = 0;
  end
  env.commit();
  env.run_frames(2);

  // Frame n: the table fills with eight requests of ONUs with no T-CONT
  env.wait_map_done();
  for (int index = 0; index < 8; index++) defects_ploam_expect(defects_idle_onu(index), 0, label);
  defects_ploam_expect(defects_served_onu(0), 1, label);

  // Frame n+1: seven are written again just after the strobe, so only the eighth is withdrawn
  env.run_frames(1);
  frame = env.current_frame();
  for (int index = 0; index < 7; index++) defects_ploam_expect(defects_idle_onu(index), 0, label);
  env.wait_map_done();
  defects_ploam_expect(defects_served_onu(1), 0, label);
  defects_ploam_expect(defects_served_onu(2), 1, label);

  // Frame n+2: the seven are withdrawn now
  env.run_frames(1);
  env.wait_map_done();
  defects_ploam_expect(defects_served_onu(2), 0, label);
  for (int index = 0; index < 6; index++) defects_ploam_expect(defects_idle_onu(index), 0, label);
  env.run_frames(2);
  map = review_map(frame + 1);
  if (review_normal(map, label)) begin
    review_check_layout(map, onu_of, profile_of);
    env.check(review_ploam(map, onu_of, defects_served_onu(1)) == 1, $sformatf(
              "%s: map %0d lacks the PLOAMu of ONU %0d", label, frame + 2, defects_served_onu(1)));
  end
  map = review_map(frame + 2);
  if (review_normal(map, label)) begin
    env.check(review_ploam(map, onu_of, defects_served_onu(2)) == 1, $sformatf(
              "%s: map %0d lacks the PLOAMu of ONU %0d", label, frame + 3, defects_served_onu(2)));
  end

  // The table is empty again. Eight requests, then a strobe that abandons the next pass in its
  // fixed sweep; the pass after it withdraws them.
  env.wait_map_done();
  for (int index = 0; index < 8; index++) defects_ploam_expect(defects_idle_onu(index), 0, label);
  env.run_frames(1);
  env.force_strobe(env.cfg.num_tcont / 4);
  env.run_frames(1);
  env.wait_map_done();
  env.check(env.open_map.done_cycle >= 0, $sformatf(
            "%s: no map_done in the pass after the abandoned one", label));
  for (int index = 0; index < 8; index++) defects_ploam_expect(defects_served_onu(index), 0, label);
  env.run_frames(2);
  env.check_counters();
endtask

// Each idle ONU has one T-CONT of another kind. After the map_done of the pass that judged their
// requests, only those of ONUs whose T-CONT can open a burst are left, so of eight requests for
// the served ONUs the first 8 - kept are taken and the rest refused.
task automatic test_ploam_can_open();
  int kept = 0;
  string label = "ploam_can_open";
  env.start();
  env.profile_set(0, 10);
  for (int index = 0; index < 8; index++) begin
    int served;
    int idle;
    served = defects_served_onu(index);
    idle   = defects_idle_onu(index);
    env.onu_set(served, 0, 1);
    env.onu_set(idle, 0, 1);
    env.tcont_set(served, served, SourceFixed, 2 << 8, 0, 2, 0);
  end

  // Never allocated
  env.tcont_set(defects_idle_onu(0), defects_idle_onu(0), SourceFixed, 0, 0, 0, 0);
  env.tcont_set(defects_idle_onu(1), defects_idle_onu(1), SourceFixed, 0, 5 << 8, 100, 4);
  env.tcont_set(defects_idle_onu(2), defects_idle_onu(2), SourceMonitor, 0, 5 << 8, 0, 4);
  env.tcont_set(defects_idle_onu(3), defects_idle_onu(3), SourceFixed, 0, 0, 100, 0, 1);

  // Can open a burst: a hint in co, a poll, a probe, a fixed word every 256 frames
  env.tcont_set(defects_idle_onu(4), defects_idle_onu(4), SourceFixed, 0, 0, 100, 3, 1);
  env.tcont_set(defects_idle_onu(5), defects_idle_onu(5), SourceReport, 0, 0, 0, 0);
  env.tcont_set(defects_idle_onu(6), defects_idle_onu(6), SourceMonitor, 0, 0, 50, 0);
  env.tcont_set(defects_idle_onu(7), defects_idle_onu(7), SourceFixed, 1, 0, 1, 0);
  kept = env.cfg.co ? 4 : 3;
  env.commit();
  env.run_frames(2);

  env.wait_map_done();
  for (int index = 0; index < 8; index++) defects_ploam_expect(defects_idle_onu(index), 0, label);
  env.run_frames(1);
  env.wait_map_done();
  for (int index = 0; index < 8; index++) begin
    defects_ploam_expect(defects_served_onu(index), index >= 8 - kept, label);
  end
  env.run_frames(3);
  env.check_counters();
endtask

// The cases where the specification leaves the withdrawal open: a write after the fixed sweep and
// before map_done, and a pass that a strobe abandons in its pack, after which the ONU of a
// request it may have withdrawn gets a T-CONT. The model takes either answer there and follows
// the block, and every later answer and map is checked.
task automatic test_ploam_open_window();
  int frame;
  string label = "ploam_open_window";
  env.cfg.strict_map_done = 0;
  env.start();
  env.profile_set(0, 10);
  for (int index = 0; index < 8; index++) begin
    env.onu_set(defects_served_onu(index), 0, 1);
    env.onu_set(defects_idle_onu(index), 0, 1);
    env.tcont_set(index, index, SourceFixed, 2 << 8, 0, 2, 0);
  end
  env.commit();
  env.run_frames(2);

  // A write in the pack of the pass that withdraws the eight
  env.wait_map_done();
  for (int index = 0; index < 8; index++) defects_ploam_expect(defects_idle_onu(index), 0, label);
  env.cfg.ready_percent = 5;
  env.run_frames(1);
  while (env.open_map.first_record_cycle < 0) @(negedge env.vif.clk);
  env.ploam(defects_served_onu(0));
  env.cfg.ready_percent = 100;
  env.wait_map_done();
  for (int index = 0; index < 7; index++) defects_ploam_expect(defects_idle_onu(index), 0, label);

  // The next pass is abandoned in its pack, and a T-CONT for the first idle ONU goes live after
  env.cfg.ready_percent = 0;
  env.run_frames(1);
  frame = env.current_frame();
  env.tcont_set(defects_idle_onu(0), defects_idle_onu(0), SourceFixed, 2 << 8, 0, 2, 0);
  env.commit();
  while (env.open_map.first_offer_cycle < 0) @(negedge env.vif.clk);
  env.check(env.current_frame() == frame, $sformatf(
            "%s: the pack did not start in frame %0d", label, frame));
  env.force_strobe(4);
  env.run_frames(1);
  env.cfg.ready_percent = 100;
  env.wait_map_done();
  env.run_frames(1);
  env.wait_map_done();

  // Every request of the idle ONUs is gone or sent by now
  for (int index = 0; index < 8; index++) defects_ploam_expect(defects_served_onu(index), 0, label);
  env.run_frames(2);
  env.check_counters();
endtask

// PLOAMu requests across a pass that an early strobe abandons about the end of its fixed sweep

// Kinds of T-CONT. All but Never can open a burst.
typedef enum int {
  KindFixed,
  KindReport,
  KindMonitor,
  KindHinted,
  KindNever
} defects_kind_e;

// Roles of the ONUs. The first five have a request pending for pass n+1, and for the abandoned
// pass n too unless it is written after the strobe of pass n. Kept, Inactive and Disabled ONUs can
// open a burst in pass n, and the commit that goes live in pass n+1 leaves Kept ones able and
// makes the other two unable. Revived ONUs can open one from pass n+1 on, Idle ones in neither
// pass. Fillers fill the table once pass n+1 has judged it.
typedef enum int {
  RoleKept,
  RoleInactive,
  RoleDisabled,
  RoleRevived,
  RoleIdle,
  RoleFiller,
  RoleBackground
} defects_role_e;

class defects_abandon_onu;
  int onu;
  int profile;
  defects_role_e role;
  bit asleep;
  bit written_late;
  int alloc_ids[$];
  defects_kind_e kinds[$];
  int words[$];
  bit deleted[$];

  function bit requested();
    return role <= RoleIdle;
  endfunction

  // A fixed rate on an active ONU, so a burst in every map
  function bit opens_always();
    if (asleep) return 0;
    foreach (kinds[index]) if (kinds[index] == KindFixed) return 1;
    return 0;
  endfunction
endclass

function automatic defects_kind_e defects_able_kind();
  return defects_kind_e'($urandom_range(env.cfg.co ? 3 : 2, 0));
endfunction

// A free slot. A late one is taken among the last four slots or the last eighth of the table,
// which the fixed sweep visits just before it ends, while there is one free.
function automatic int defects_abandon_slot(ref bit used[], input bit late);
  int slot;
  int tries = 0;
  int low;
  low  = $urandom_range(1, 0) ? env.cfg.num_tcont - 4 : env.cfg.num_tcont * 7 / 8;
  slot = $urandom_range(env.cfg.num_tcont - 1, late ? low : 0);
  while (used[slot]) begin
    tries++;
    slot = $urandom_range(env.cfg.num_tcont - 1, (late && tries < 32) ? low : 0);
  end
  used[slot] = 1;
  return slot + env.cfg.num_tcont * $urandom_range(3, 0);
endfunction

function automatic defects_abandon_onu defects_abandon_unit(int onu, defects_role_e role,
                                                            ref bit used[]);
  defects_abandon_onu unit;
  int tconts;
  int most;
  unit = new();
  unit.onu = onu;
  unit.role = role;
  unit.profile = $urandom_range(env.cfg.num_profile - 1, 0);
  unit.written_late = role <= RoleIdle && $urandom_range(3, 0) == 0;
  most = env.cfg.num_tcont > 64 ? 3 : 2;
  case (role)
    RoleRevived: begin
      unit.asleep = $urandom_range(1, 0);
      tconts = 1;
    end
    RoleIdle: begin
      unit.asleep = $urandom_range(2, 0) == 0;
      tconts = $urandom_range(1, 0);
    end
    RoleFiller: tconts = $urandom_range(2, 1);
    RoleBackground: tconts = $urandom_range(most + 1, 1);
    default: tconts = $urandom_range(most, 1);
  endcase
  for (int index = 0; index < tconts; index++) begin
    defects_kind_e kind;
    bit late;
    late = role <= RoleIdle && $urandom_range(3, 0) != 0;
    case (role)
      RoleKept, RoleFiller: kind = index == 0 ? KindFixed : defects_able_kind();
      RoleInactive: kind = (index == 0 && $urandom_range(1, 0)) ? KindFixed : defects_able_kind();
      RoleDisabled: kind = defects_able_kind();
      RoleRevived, RoleIdle: kind = unit.asleep ? KindFixed : KindNever;
      default: kind = $urandom_range(1, 0) ? KindFixed : KindReport;
    endcase
    unit.alloc_ids.push_back(defects_abandon_slot(used, late));
    unit.kinds.push_back(kind);
    unit.words.push_back($urandom_range(8, 1));
    unit.deleted.push_back(role == RoleDisabled && $urandom_range(1, 0));
  end
  return unit;
endfunction

// At least one ONU keeps its request and one loses it. Small builds give every ONU a role, full
// size ones 16 to 200 background ONUs.
function automatic void defects_abandon_plan(ref defects_abandon_onu plan[$]);
  int order[$];
  int depth;
  int revived;
  int idle;
  int able;
  int background;
  bit used[];
  used = new[env.cfg.num_tcont];
  depth = env.cfg.ploam_depth;
  revived = $urandom_range(1, 0);
  idle = $urandom_range(1, 0);
  able = $urandom_range(depth - revived - idle, 2);
  for (int onu = 0; onu < env.cfg.num_onu; onu++) order.push_back(onu);
  order.shuffle();
  background = env.cfg.num_onu - able - revived - idle - depth;
  if (env.cfg.num_onu > 64 && background > 16) background = $urandom_range(200, 16);
  plan.delete();
  for (int index = 0; index < able; index++) begin
    defects_role_e role;
    if (index == 0) role = RoleKept;
    else if (index == 1) role = $urandom_range(1, 0) ? RoleInactive : RoleDisabled;
    else role = defects_role_e'($urandom_range(2, 0));
    plan.push_back(defects_abandon_unit(order.pop_front(), role, used));
  end
  repeat (revived) plan.push_back(defects_abandon_unit(order.pop_front(), RoleRevived, used));
  repeat (idle) plan.push_back(defects_abandon_unit(order.pop_front(), RoleIdle, used));
  repeat (depth) plan.push_back(defects_abandon_unit(order.pop_front(), RoleFiller, used));
  repeat (background) begin
    plan.push_back(defects_abandon_unit(order.pop_front(), RoleBackground, used));
  end
endfunction

task automatic defects_abandon_tcont(defects_abandon_onu unit, int index);
  int alloc_id;
  int words;
  alloc_id = unit.alloc_ids[index];
  words = unit.words[index];
  case (unit.kinds[index])
    KindFixed: env.tcont_set(alloc_id, unit.onu, SourceFixed, words << 8, 0, words, 0);
    KindReport: env.tcont_set(alloc_id, unit.onu, SourceReport, 0, 0, 8 * words, 0);
    KindMonitor: env.tcont_set(alloc_id, unit.onu, SourceMonitor, 0, 0, 8 * words, 0);
    KindHinted: begin
      env.tcont_set(alloc_id, unit.onu, SourceFixed, 0, words[0] << 8, 16, words[0] ? 0 : 2, 1);
    end
    default: env.tcont_set(alloc_id, unit.onu, SourceFixed, 0, 0, 0, 0);
  endcase
endtask

task automatic defects_abandon_provision(defects_abandon_onu plan[$], ref int onu_of[int],
                                         ref int profile_of[int]);
  for (int profile = 0; profile < env.cfg.num_profile; profile++) begin
    env.profile_set(profile, $urandom_range(24, 4));
  end
  foreach (plan[position]) begin
    defects_abandon_onu unit;
    unit = plan[position];
    env.onu_set(unit.onu, unit.profile, !unit.asleep);
    profile_of[unit.onu] = unit.profile;
    foreach (unit.alloc_ids[index]) begin
      defects_abandon_tcont(unit, index);
      onu_of[unit.alloc_ids[index]] = unit.onu;
    end
  end
  env.commit();
endtask

// Shadow changes for the commit that goes live in pass n+1
task automatic defects_abandon_stage(defects_abandon_onu unit);
  case (unit.role)
    RoleInactive: begin
      env.onu_set(unit.onu, unit.profile, 0);
      unit.asleep = 1;
    end
    RoleDisabled: begin
      foreach (unit.alloc_ids[index]) begin
        unit.kinds[index] = KindNever;
        if (unit.deleted[index]) env.tcont_del(unit.alloc_ids[index]);
        else defects_abandon_tcont(unit, index);
      end
    end
    RoleRevived: begin
      if (unit.asleep) begin
        env.onu_set(unit.onu, unit.profile, 1);
        unit.asleep = 0;
      end else begin
        unit.kinds[0] = KindFixed;
        defects_abandon_tcont(unit, 0);
      end
    end
    default: ;
  endcase
endtask

// Inactive and Disabled ONUs can open a burst again, with no new request
task automatic defects_abandon_wake(defects_abandon_onu unit);
  case (unit.role)
    RoleInactive: begin
      env.onu_set(unit.onu, unit.profile, 1);
      unit.asleep = 0;
    end
    RoleDisabled: begin
      foreach (unit.alloc_ids[index]) begin
        unit.kinds[index]   = KindFixed;
        unit.deleted[index] = 0;
        defects_abandon_tcont(unit, index);
      end
    end
    default: ;
  endcase
endtask

function automatic void defects_abandon_show(defects_abandon_onu plan[$]);
  foreach (plan[position]) begin
    defects_abandon_onu unit;
    string text = "";
    unit = plan[position];
    if (unit.role == RoleBackground) continue;
    foreach (unit.alloc_ids[index]) begin
      string tcont;
      tcont = $sformatf(
          " %0d (slot %0d, %s%s)",
          unit.alloc_ids[index],
          unit.alloc_ids[index] % env.cfg.num_tcont,
          unit.kinds[index].name(),
          unit.deleted[index] ? ", deleted" : ""
      );
      text = {text, tcont};
    end
    $display("ONU %0d %s%s%s:%s", unit.onu, unit.role.name(), unit.asleep ? " inactive" : "",
             unit.written_late ? " requested late" : "", text == "" ? " no T-CONT" : text);
  end
endfunction

// Cycle in which the fixed sweep of the pass that started at `strobe` ends, when no strobe cuts
// it. In these builds that is 2N + 10 with no record to store (a pass under a deadline below that
// sends no fallback map), and the sweep waits one to two cycles for each status record that the
// upstream framer sends meanwhile (found from where a cut begins to let the pass withdraw a
// request).
function automatic int defects_abandon_sweep_end(longint strobe);
  int sweep_end;
  sweep_end = 2 * env.cfg.num_tcont + 10;
  repeat (4) begin
    int records;
    records = env.upstream.ready.size();
    foreach (env.upstream.due[cycle]) begin
      if (cycle <= strobe + sweep_end) records += env.upstream.due[cycle].size();
    end
    sweep_end = 2 * env.cfg.num_tcont + 10 + records * 3 / 2;
  end
  return sweep_end;
endfunction

// Cycle of the strobe that cuts the pass, from its fixed sweep's end. A third of the cuts fall
// within about 30 cycles of that end, a third within 80, and the rest from 300 cycles before it
// to 150 after.
function automatic int defects_abandon_offset();
  int offset;
  int band;
  if ($value$plusargs("offset=%d", offset)) return offset;
  band = $urandom_range(2, 0);
  case (band)
    0: return $urandom_range(56, 0) - 32;
    1: return $urandom_range(160, 0) - 80;
    default: return $urandom_range(450, 0) - 300;
  endcase
endfunction

// PLOAMu flag of an ONU's burst as the role and the answers so far require
task automatic defects_abandon_expect(olv_map_result map, int onu_of[int], defects_abandon_onu unit,
                                      int expected, string label);
  int seen;
  seen = review_ploam(map, onu_of, unit.onu);
  env.check(seen == expected, $sformatf(
            "%s: map %0d: ONU %0d (%s) has PLOAMu %0d, expected %0d (-1 is no burst)",
            label,
            (map.frame + 1) % 65536,
            unit.onu,
            unit.role.name(),
            seen,
            expected
            ));
endtask

// Requests pending for pass n or written just after its strobe, and a strobe that abandons pass n
// about the end of its fixed sweep. The commit that pass n+1 makes live leaves some ONUs able to
// open a burst and makes others unable.
// After the map_done of pass n+1 the table holds only the requests of ONUs that can open a burst,
// which a fill with requests of other ONUs shows, and the withdrawn requests never come back.
// The block is reset for each iteration, so that the maps up to the abandoned pass are compared
// with the model. Later maps are held to the invariants and to the checks here.
task automatic test_ploam_abandon();
  int iterations;
  int before_end = 0;
  int after_end = 0;
  int revived_served = 0;
  int revived_removed = 0;
  string label = "ploam_abandon";
  if (!$value$plusargs("iterations=%d", iterations)) begin
    iterations = env.cfg.num_tcont > 64 ? 16 : 40;
  end
  env.cfg.strict_map_done = 0;
  env.cfg.watchdog_cycles = (16 * longint'(iterations) + 20) * env.cfg.frame_words;
  env.start();

  for (int iteration = 0; iteration < iterations; iteration++) begin
    defects_abandon_onu plan[$];
    int onu_of[int];
    int profile_of[int];
    int frame;
    int cut;
    int sweep_end;
    int offset;
    int kept = 0;
    int withdrawn = 0;
    int late = 0;
    int present;
    int taken = 0;
    int revived = -1;
    longint strobe;
    olv_map_result judged;
    olv_map_result woken;
    olv_map_result settled;
    if (iteration > 0) env.reset_dut(4);
    defects_abandon_plan(plan);
    if (env.verbose) defects_abandon_show(plan);
    defects_abandon_provision(plan, onu_of, profile_of);
    env.run_frames(3);

    // Frame n-1: the requests and the staged changes
    env.wait_map_done();
    frame = env.current_frame();
    foreach (plan[position]) begin
      if (plan[position].requested() && !plan[position].written_late) begin
        defects_ploam_expect(plan[position].onu, 0, label);
      end
    end
    foreach (plan[position]) defects_abandon_stage(plan[position]);
    env.check(env.current_frame() == frame, $sformatf(
              "%s: the requests spilled into frame %0d", label, env.current_frame()));

    // Frame n: the COMMIT and the late requests just after the strobe, then the strobe that
    // abandons pass n
    strobe = env.downstream.next_strobe;
    while (env.now < strobe) @(negedge env.vif.clk);
    sweep_end = defects_abandon_sweep_end(strobe);
    offset = defects_abandon_offset();
    cut = sweep_end + offset < 40 ? 40 : sweep_end + offset;
    env.force_strobe(cut);
    env.commit();
    foreach (plan[position]) begin
      if (!plan[position].written_late) continue;
      defects_ploam_expect(plan[position].onu, 0, label);
      late++;
    end
    env.check(env.now < strobe + cut - 1 && env.current_frame() == (frame + 1) % 65536, $sformatf(
              "%s: the COMMIT and the requests ended in cycle %0d, the strobe comes in cycle %0d",
              label,
              env.now - strobe,
              cut
              ));
    env.run_frames(1);
    env.check(env.maps[$].frame == (frame + 1) % 65536 && env.maps[$].status == 0, $sformatf(
              "%s: the map of frame %0d ended with status %0d before the strobe in cycle %0d",
              label,
              env.maps[$].frame,
              env.maps[$].status,
              cut
              ));

    // Pass n+1 judges the requests
    env.wait_map_done();
    judged = env.open_map;
    if (!review_normal(judged, label)) break;
    review_check_layout(judged, onu_of, profile_of);
    foreach (plan[position]) begin
      defects_abandon_onu unit;
      unit = plan[position];
      case (unit.role)
        RoleKept: begin
          defects_abandon_expect(judged, onu_of, unit, 1, label);
          kept++;
        end
        RoleInactive, RoleDisabled: begin
          defects_abandon_expect(judged, onu_of, unit, -1, label);
          withdrawn++;
        end
        RoleIdle:   defects_abandon_expect(judged, onu_of, unit, -1, label);
        RoleFiller: defects_abandon_expect(judged, onu_of, unit, 0, label);

        // Whether pass n withdrew a request pending for it is left open when its fixed sweep
        // had ended
        RoleRevived: begin
          revived = review_ploam(judged, onu_of, unit.onu);
          env.check(revived >= 0 && (revived == 1 || !unit.written_late), $sformatf(
                    "%s: map %0d: revived ONU %0d has PLOAMu %0d (-1 is no burst)",
                    label,
                    (judged.frame + 1) % 65536,
                    unit.onu,
                    revived
                    ));
          if (revived == 1 && !unit.written_late) revived_served++;
          if (revived == 0) revived_removed++;
        end
        default: begin
          env.check(review_ploam(judged, onu_of, unit.onu) != 1, $sformatf(
                    "%s: map %0d has PLOAMu for ONU %0d, which has no request",
                    label,
                    (judged.frame + 1) % 65536,
                    unit.onu
                    ));
        end
      endcase
    end

    // The fill: the table holds the kept requests and a revived one that was served
    frame   = env.current_frame();
    present = kept + (revived == 1 ? 1 : 0);
    foreach (plan[position]) begin
      if (plan[position].role != RoleFiller) continue;
      defects_ploam_expect(plan[position].onu, taken >= env.cfg.ploam_depth - present, label);
      taken++;
    end
    foreach (plan[position]) defects_abandon_wake(plan[position]);
    env.commit();
    env.check(env.current_frame() == frame, $sformatf(
              "%s: the fill spilled into frame %0d", label, env.current_frame()));
    $display(
        "%s: iteration %0d, strobe in cycle %0d of pass n (%0d from its fixed sweep's end), %0d kept, %0d withdrawn, %0d requested late, revived %s",
        label, iteration, cut, cut - sweep_end, kept, withdrawn, late,
        revived < 0 ? "none" : (revived == 1 ? "served" : "removed"));
    if (cut < sweep_end) before_end++;
    else after_end++;

    // Two more maps: only the fillers that were taken carry PLOAMu, in the first of them
    env.run_frames(1);
    env.wait_map_done();
    woken = env.open_map;
    env.run_frames(1);
    env.wait_map_done();
    settled = env.open_map;
    if (review_normal(woken, label) && review_normal(settled, label)) begin
      int filler = 0;
      review_check_layout(woken, onu_of, profile_of);
      review_check_layout(settled, onu_of, profile_of);
      foreach (plan[position]) begin
        defects_abandon_onu unit;
        unit = plan[position];
        if (unit.role == RoleFiller) begin
          defects_abandon_expect(woken, onu_of, unit,
                                 filler < env.cfg.ploam_depth - present ? 1 : 0, label);
          defects_abandon_expect(settled, onu_of, unit, 0, label);
          filler++;
        end else if (unit.opens_always()) begin
          defects_abandon_expect(woken, onu_of, unit, 0, label);
          defects_abandon_expect(settled, onu_of, unit, 0, label);
        end else begin
          int first;
          int second;
          first  = review_ploam(woken, onu_of, unit.onu);
          second = review_ploam(settled, onu_of, unit.onu);
          env.check(first != 1 && second != 1, $sformatf(
                    "%s: ONU %0d (%s) has PLOAMu in map %0d or %0d with no request",
                    label,
                    unit.onu,
                    unit.role.name(),
                    (woken.frame + 1) % 65536,
                    (settled.frame + 1) % 65536
                    ));
        end
      end
    end
    env.check_counters();
  end
  $display("%s: %0d strobes before the end of the fixed sweep, %0d from it on", label, before_end,
           after_end);
  $display("%s: revived requests pending for pass n served in pass n+1 %0d, removed by pass n %0d",
           label, revived_served, revived_removed);
endtask

// 400 fixed T-CONTs of 8 words on 100 ONUs (64 on 16 at small size), overhead 10, then a commit
task automatic defects_pack_provision();
  int tconts;
  int onus;
  tconts = env.cfg.num_tcont < 400 ? env.cfg.num_tcont : 400;
  onus   = env.cfg.num_onu < 100 ? env.cfg.num_onu : 100;
  env.profile_set(0, 10);
  for (int onu = 0; onu < onus; onu++) env.onu_set(onu, 0, 1);
  for (int alloc_id = 0; alloc_id < tconts; alloc_id++) begin
    env.tcont_set(alloc_id, alloc_id % onus, SourceFixed, 8 << 8, 0, 8, 0);
  end
  env.commit();
endtask

// The framer takes a record in about one cycle in 20. After it has taken 1 to 40 records of a
// map, rst_n is asserted for 1 to 6 cycles while the framer runs on. In the first cycle out of
// reset an APB access is made and rec_ready is high. Every map_done is checked by the framer
// model, which drops records only at map_abort.
task automatic test_reset_pack();
  int iterations;
  if (!$value$plusargs("iterations=%d", iterations)) iterations = 4;
  env.cfg.ready_percent = 5;
  env.start();
  defects_pack_provision();
  env.run_frames(3);

  for (int iteration = 0; iteration < iterations; iteration++) begin
    int target;
    int cycles;
    int taken;
    longint released;
    olv_apb_item item;
    int unsigned arg_value;
    target = $urandom_range(40, 1);
    cycles = $urandom_range(6, 1);
    arg_value = $urandom();

    // The map to cut, in its pack phase
    env.run_frames(1);
    while (env.downstream.held.size() < target && env.open_map.done_cycle < 0) begin
      @(negedge env.vif.clk);
    end
    taken = env.downstream.held.size();
    if (taken < target) begin
      env.error($sformatf("reset_pack: the map ended after %0d records, before the reset", taken));
      break;
    end
    env.check(env.downstream.next_strobe - env.now > 2 * env.cfg.num_tcont + 64, $sformatf(
              "reset_pack: the pack phase runs until %0d cycles before the strobe",
              env.downstream.next_strobe - env.now
              ));
    $display(
        "reset_pack: rst_n asserted for %0d cycles in cycle %0d of frame %0d, %0d records taken",
        cycles, env.now - env.last_strobe_cycle, env.current_frame(), taken);
    env.vif.rst_n = 1'b0;
    env.wait_cycles(cycles);
    env.vif.rst_n = 1'b1;

    // The block leaves reset two cycles after rst_n rises
    @(negedge env.vif.clk);
    released = env.release_cycle;
    item = new();
    item.write = iteration[0];
    item.addr = iteration[0] ? RegCmdArg1 : RegStatus;
    item.wdata = arg_value;
    env.apb.pending.push_back(item);
    env.downstream.ready_cycle = released + 2;
    while (!item.done) @(negedge env.vif.clk);
    env.check(item.setup_cycle == released + 2, $sformatf(
              "reset_pack: APB access in cycle %0d, the first cycle out of reset is %0d",
              item.setup_cycle,
              released + 2
              ));
    env.check(!item.pslverr, $sformatf(
              "reset_pack: PSLVERR on the first access out of reset to 0x%03x", item.addr));
    if (!item.write) begin
      env.check(!item.rdata[StatusInitDone],
                "reset_pack: STATUS shows initialization done at once");
    end else begin
      int unsigned value;
      env.read(RegCmdArg1, value);
      env.check(value == arg_value, $sformatf(
                "reset_pack: CMD_ARG1 reads 0x%08x after 0x%08x was written out of reset",
                value,
                arg_value
                ));
    end

    // Provision again and run two maps, the framer taking records at the same rate
    env.wait_init();
    env.check_counters();
    defects_pack_provision();
    env.run_frames(3);
  end
  env.check_counters();
endtask

// Rising edges of clk seen by the reset watch, in all and since the latest release of rst_n
// (edge 1 is the first with rst_n high, 0 while it is low)
longint defects_edge;
int defects_since_release;
longint defects_abort_edges[$];
int defects_map_id;
int defects_held_ids[$];
bit defects_watching;

// Checks every edge against the reset rules, and frames the records by the map they were sent
// in. A reset starts a new map for this framer, so records that a reset cut and no map_abort
// dropped show up at the next map_done.
task automatic defects_watch_reset();
  defects_since_release = 1000;
  while (defects_watching) begin
    @(posedge env.vif.clk);
    defects_edge++;
    if (env.vif.rst_n !== 1'b1) begin
      if (defects_since_release > 0) defects_map_id++;
      defects_since_release = 0;
    end else if (defects_since_release < 1000) begin
      defects_since_release++;
    end

    // Ports closed until the block has left reset at edge 2
    if (defects_since_release <= 2 && (env.vif.rec_valid === 1'b1 || env.vif.pready === 1'b1 ||
                                       env.vif.qw_ready === 1'b1 || env.vif.hint_ready === 1'b1))
    begin
      env.error($sformatf(
                "reset_twice: rec_valid %b, pready %b, qw_ready %b or hint_ready %b high at edge %0d after the release",
                env.vif.rec_valid,
                env.vif.pready,
                env.vif.qw_ready,
                env.vif.hint_ready,
                defects_since_release
                ));
    end

    // map_abort at edge 4 of every release and nowhere else
    if (env.vif.map_abort === 1'b1) begin
      defects_abort_edges.push_back(defects_edge);
      env.check(defects_since_release == 4, $sformatf(
                "reset_twice: map_abort at edge %0d after the release (0 while rst_n is low)",
                defects_since_release
                ));
    end else begin
      env.check(defects_since_release != 4,
                "reset_twice: no map_abort at edge 4 after the release");
    end

    // The framer's records, each tagged with its map
    if (env.vif.rec_valid === 1'b1 && env.vif.rec_ready === 1'b1) begin
      defects_held_ids.push_back(defects_map_id);
    end
    if (env.vif.map_abort === 1'b1) begin
      defects_held_ids.delete();
      defects_map_id++;
    end
    if (env.vif.map_done === 1'b1) begin
      int others = 0;
      foreach (defects_held_ids[index]) begin
        if (defects_held_ids[index] != defects_map_id) others++;
      end
      env.check(others == 0, $sformatf(
                "reset_twice: the framer holds %0d records of an earlier map at a map_done with map_count %0d",
                others,
                env.vif.map_count
                ));
      defects_held_ids.delete();
      defects_map_id++;
    end
  end
endtask

function automatic string defects_edges_text(longint edges[$]);
  string text = "";
  foreach (edges[index]) text = {text, $sformatf(index > 0 ? " %0d" : "%0d", edges[index])};
  return edges.size() > 0 ? text : "none";
endfunction

// rst_n stays high for `gap` edges between the two resets: the second reset starts before the
// map_abort of the first release for a gap of 1 to 3, and after it from 4 on
function automatic int defects_gap(int choice);
  return choice < 5 ? choice + 1 : $urandom_range(40, 6);
endfunction

// As reset_pack, a reset of 1 to 6 cycles after 1 to 40 records of a map, but rst_n falls again
// for 1 to 6 cycles after the given gap. Every edge from the first fall on is checked by the
// watch, and the aborts of each iteration are matched with the releases. Each run of six
// iterations takes gaps of 1 to 5 and one of 6 to 40 in random order.
task automatic test_reset_twice();
  int iterations;
  int choices[$];
  bit kinds_seen[int];
  if (!$value$plusargs("iterations=%d", iterations)) iterations = 6;
  env.cfg.ready_percent = 5;
  env.start();
  defects_pack_provision();
  env.run_frames(3);
  defects_edge   = 0;
  defects_map_id = 0;
  defects_held_ids.delete();
  defects_abort_edges.delete();
  defects_watching = 1;
  fork
    defects_watch_reset();
  join_none

  for (int iteration = 0; iteration < iterations; iteration++) begin
    int target;
    int first_cycles;
    int second_cycles;
    int choice;
    int gap;
    int taken;
    int compared;
    longint window;
    longint margin;
    longint first_fall;
    longint first_release;
    longint last_release;
    longint expected[$];
    longint seen[$];
    string seen_text;
    string expected_text;
    olv_apb_item item;
    olv_map_result last;
    if (choices.size() == 0) begin
      for (int kind = 0; kind < 6; kind++) choices.push_back(kind);
      choices.shuffle();
    end
    target = $urandom_range(40, 1);
    first_cycles = $urandom_range(6, 1);
    second_cycles = $urandom_range(6, 1);
    choice = choices.pop_front();
    gap = defects_gap(choice);
    kinds_seen[choice] = 1;
    window = first_cycles + gap + second_cycles + 8;
    margin = 2 * env.cfg.num_tcont + 64 + window;

    // The map to cut, in its pack phase
    env.run_frames(1);
    while (env.downstream.held.size() < target && env.open_map.done_cycle < 0) begin
      @(negedge env.vif.clk);
    end
    taken = env.downstream.held.size();
    if (taken < target) begin
      env.error($sformatf("reset_twice: the map ended after %0d records, before the reset", taken));
      break;
    end
    env.check(env.downstream.next_strobe - env.now > margin, $sformatf(
              "reset_twice: the pack phase runs until %0d cycles before the strobe, %0d are needed",
              env.downstream.next_strobe - env.now,
              margin
              ));
    $display(
        "reset_twice: rst_n low for %0d cycles in cycle %0d of frame %0d after %0d records, high for %0d edges, low for %0d cycles",
        first_cycles, env.now - env.last_strobe_cycle, env.current_frame(), taken, gap,
        second_cycles);

    // Two resets; the framer takes every record offered meanwhile
    env.cfg.ready_percent = 100;
    first_fall = defects_edge + 1;
    env.vif.rst_n = 1'b0;
    env.wait_cycles(first_cycles);
    env.vif.rst_n = 1'b1;
    first_release = defects_edge + 1;
    env.wait_cycles(gap);
    env.vif.rst_n = 1'b0;
    env.wait_cycles(second_cycles);
    env.vif.rst_n = 1'b1;
    last_release  = defects_edge + 1;

    // First cycle out of reset: an APB read of STATUS and rec_ready high
    @(negedge env.vif.clk);
    env.cfg.ready_percent = 5;
    item = new();
    item.write = 0;
    item.addr = RegStatus;
    env.apb.pending.push_back(item);
    env.downstream.ready_cycle = env.release_cycle + 2;
    env.check(env.release_cycle == env.now && defects_edge == last_release, $sformatf(
              "reset_twice: the environment saw the release at %0d, the watch at edge %0d of %0d",
              env.release_cycle,
              last_release,
              defects_edge
              ));
    while (!item.done) @(negedge env.vif.clk);
    env.check(item.setup_cycle == env.release_cycle + 2 && !item.pslverr, $sformatf(
              "reset_twice: APB access in cycle %0d with PSLVERR %b, the first cycle out of reset is %0d",
              item.setup_cycle,
              item.pslverr,
              env.release_cycle + 2
              ));
    env.check(!item.rdata[StatusInitDone], "reset_twice: STATUS shows initialization done at once");

    // One map_abort per release whose rst_n stays high through edge 4
    env.wait_cycles(8);
    if (gap >= 4) expected.push_back(first_release + 3);
    expected.push_back(last_release + 3);
    foreach (defects_abort_edges[index]) begin
      if (defects_abort_edges[index] >= first_fall) begin
        seen.push_back(defects_abort_edges[index] - first_fall + 1);
      end
    end
    foreach (expected[index]) expected[index] -= first_fall - 1;
    seen_text = defects_edges_text(seen);
    expected_text = defects_edges_text(expected);
    env.check(seen_text == expected_text, $sformatf(
              "reset_twice: map_abort at edges %s counted from the first fall of rst_n, expected %s",
              seen_text,
              expected_text
              ));

    // Provision again and run two maps with the model
    env.wait_init();
    env.check_counters();
    compared = env.maps_compared;
    defects_pack_provision();
    env.run_frames(3);
    last = env.maps[$];
    env.check(env.maps_compared >= compared + 2 && last.status == 1 && last.records.size() > 0,
              $sformatf(
              "reset_twice: %0d maps compared with the model after the reset, the last with status %0d and %0d records",
              env.maps_compared - compared,
              last.status,
              last.records.size()
              ));
    defects_abort_edges.delete();
  end
  defects_watching = 0;
  env.check_counters();
  $display("reset_twice: %0d of the 6 kinds of gap covered (1 to 5 edges, 6 to 40 edges)",
           kinds_seen.size());
endtask

task automatic run_defect_test(string name, output bit matched);
  matched = 1;
  case (name)
    "ploam_inactive": test_ploam_inactive();
    "ploam_no_tcont": test_ploam_no_tcont();
    "ploam_never_granted": test_ploam_never_granted();
    "ploam_withdraw_timing": test_ploam_withdraw_timing();
    "ploam_can_open": test_ploam_can_open();
    "ploam_open_window": test_ploam_open_window();
    "ploam_abandon": test_ploam_abandon();
    "reset_pack": test_reset_pack();
    "reset_twice": test_reset_twice();
    default: matched = 0;
  endcase
endtask
