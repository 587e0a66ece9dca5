// Fill with T-CONTs held below the minimum grant, included in module tb

// FIGURE line and the fill target
task automatic held_fill_check(string label, int maps, real lowest, int lowest_frame, int low_maps,
                               int measured, int no_room);
  $display(
      "FIGURE %s: %0.3f%% lowest fill of the %0d overloaded maps among %0d from the commit (map of frame %0d, %s), %0d maps below %0.1f%%",
      label, lowest, measured, maps, lowest_frame, target_no_room_text(no_room), low_maps,
      TargetFillPercent);
  env.check(lowest >= TargetFillPercent, $sformatf(
            "%s: fill %0.3f%% in the map of frame %0d, %0d maps below %0.1f%%",
            label,
            lowest,
            lowest_frame,
            low_maps,
            TargetFillPercent
            ));
endtask

// G = 600 above every share: 255 T-CONTs of weight 8 capped at 600 words and one uncapped T-CONT
// of weight 1, one on each ONU, overhead 40. The fair level is about 14 words a unit of weight,
// so a map can only be filled by a few records of G or more. Every T-CONT reports a backlog in
// the frame after the commit, and every overloaded map from the first is measured.
task automatic test_surplus_held_first();
  int  last = env.cfg.num_onu - 1;
  int  maps = 32;
  int  low_maps;
  int  lowest_frame;
  int  no_room;
  int  measured;
  real lowest;
  env.cfg.watchdog_cycles = (maps + 16) * longint'(env.cfg.frame_words);
  env.start();
  target_first_watch();
  env.param_set(ParamMinGrant, 600);
  surplus_onus(40, 40, 40, 40);
  for (int alloc_id = 0; alloc_id <= last; alloc_id++) begin
    env.tcont_set(alloc_id, alloc_id, SourceReport, 0, 0, (alloc_id < last) ? 600 : WordMax,
                  (alloc_id < last) ? 8 : 1);
    env.traffic(alloc_id, TrafficBacklog, 0);
  end
  env.commit();
  env.run_frames(1);
  target_dense_intake(last + 1);
  surplus_fill_run("surplus_held_first", maps, 0, 0, lowest, low_maps, lowest_frame, no_room,
                   measured);
  held_fill_check("surplus_held_first", maps, lowest, lowest_frame, low_maps, measured, no_room);
  target_first_report("surplus_held_first");
endtask

// Every share at least G = 64 on bursts of 257 to 340 overhead words: 110 T-CONTs capped at 70
// words and 4 uncapped ones, all of weight 1, and 4 idle monitor-sourced T-CONTs capped at 128,
// one on each of ONUs 0 to 117, whose profiles are drawn from the seed. The poll interval is 2.
// The framer strobes 500 to 2,000 cycles after each map_done, so every T-CONT is muted (see
// surplus_mute). The monitors then never report, keep a demand of 0 and are only probed.
task automatic test_surplus_share_bound();
  int overhead[4] = '{314, 257, 340, 290};
  int count = 118;
  int alloc_ids[$];
  int maps = 26;
  int low_maps;
  int lowest_frame;
  int no_room;
  int measured;
  real lowest;
  if (env.cfg.num_onu < count || env.cfg.num_tcont < count) begin
    env.error($sformatf(
              "surplus_share_bound: needs %0d ONUs and T-CONTs, the build has %0d and %0d",
              count,
              env.cfg.num_onu,
              env.cfg.num_tcont
              ));
    return;
  end
  env.cfg.watchdog_cycles = (maps + 16) * longint'(env.cfg.frame_words);
  env.start();
  target_first_watch();
  env.param_set(ParamMinGrant, 64);
  env.param_set(ParamPollInterval, 2);
  for (int profile = 0; profile < env.cfg.num_profile; profile++)
    env.profile_set(profile, overhead[profile]);
  for (int onu = 0; onu < count; onu++)
    env.onu_set(onu, $urandom_range(env.cfg.num_profile - 1, 0), 1);

  // Capped, idle monitors, then uncapped
  for (int alloc_id = 0; alloc_id < count; alloc_id++) begin
    if (alloc_id >= 110 && alloc_id < 114) begin
      env.tcont_set(alloc_id, alloc_id, SourceMonitor, 0, 0, 128, 1);
    end else begin
      env.tcont_set(alloc_id, alloc_id, SourceReport, 0, 0, (alloc_id < 110) ? 70 : WordMax, 1);
      env.traffic(alloc_id, TrafficBacklog, 0);
    end
    alloc_ids.push_back(alloc_id);
  end
  surplus_mute(alloc_ids);
  env.commit();
  surplus_fill_run("surplus_share_bound", maps, 500, 2000, lowest, low_maps, lowest_frame, no_room,
                   measured);
  held_fill_check("surplus_share_bound", maps, lowest, lowest_frame, low_maps, measured, no_room);
  target_first_report("surplus_share_bound");
endtask

task automatic run_held_test(string name, output bit matched);
  matched = 1;
  case (name)
    "surplus_held_first": test_surplus_held_first();
    "surplus_share_bound": test_surplus_share_bound();
    default: matched = 0;
  endcase
endtask
