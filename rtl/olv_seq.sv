// Frame sequencer
//
// Loads the frame number at every strobe and steps the pass through drain, commit, the fixed and
// assured sweeps, the surplus rounds and the pack, one done pulse from the owning unit per phase.
// An abandoned pass (early strobe, or a deadline after the fixed sweep) takes one cycle of
// abandon in which the old phase is held and its done pulses are ignored, so every unit is idle
// before the next phase starts. A strobe during the commit phase lets the commit sweep finish,
// and a deadline before the end of the fixed sweep lets the fixed sweep run, so that every slot
// consumes its record and shifts its history in every frame.

module olv_seq
  import olv_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    parameter olv_config_t Config = DefaultConfig
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    input logic rst_n,

    // Frame start
    input logic              fs_strobe,
    input logic [FrameW-1:0] fs_frame,

    // Done and status from the units
    input logic init_done,
    input logic cfg_drained,
    input logic hint_drained,
    input logic commit_pending,
    input logic commit_done,
    input logic sweep_done,
    input logic surplus_done,
    input logic map_complete,
    input logic deadline_hit,

    // Sequence
    output phase_e                   phase,
    output logic                     phase_start,
    output logic                     strobe,
    output logic                     abandon,
    output logic                     intake_en,
    output logic        [FrameW-1:0] frame,
    output map_status_e              last_map,
    output pass_ctx_t                pass_ctx,
    output logic        [CycleW-1:0] cycle
);

  localparam logic [CycleW-1:0] CycleMax = '1;

  // Sequence state
  phase_e                   phase_q;
  phase_e                   phase_d;
  phase_e                   target_q;
  phase_e                   target_d;
  logic                     start_q;
  logic                     start_d;
  logic                     hold_q;
  logic                     hold_d;
  logic                     abandon_q;
  logic                     abandon_d;
  logic                     lost_q;
  logic                     lost_d;
  logic                     restart_q;
  logic                     restart_d;
  map_status_e              outcome_q;
  map_status_e              outcome_d;

  // Frame state
  logic                     strobe_q;
  logic                     seen_q;
  logic        [FrameW-1:0] frame_q;
  map_status_e              last_map_q;
  logic        [CycleW-1:0] cycle_q;

  logic                     accept;
  logic                     drained;
  logic                     lost_now;
  logic                     late_build;

  assign accept = fs_strobe && init_done;
  assign drained = cfg_drained && hint_drained;
  // A deadline in an abandon cycle belongs to the pass about to drain
  assign lost_now = lost_q || (deadline_hit && (hold_q ? target_q == PhDrain :
                                                phase_q inside {PhDrain, PhCommit, PhFixed}));
  assign late_build = deadline_hit && phase_q inside {PhAssured, PhSurplus, PhPack};

  // Next phase
  always_comb begin
    phase_d   = phase_q;
    target_d  = target_q;
    start_d   = 1'b0;
    hold_d    = 1'b0;
    abandon_d = 1'b0;
    lost_d    = lost_now;
    restart_d = restart_q;
    outcome_d = outcome_q;

    if (hold_q) begin
      phase_d = target_q;
      start_d = 1'b1;
    end else begin
      case (phase_q)
        PhInit: begin
          if (init_done) begin
            phase_d = PhIdle;
            start_d = 1'b1;
          end
        end

        PhDrain: begin
          if (!start_q && drained) begin
            phase_d = commit_pending ? PhCommit : PhFixed;
            start_d = 1'b1;
          end
        end

        PhCommit: begin
          if (commit_done) begin
            phase_d   = restart_q ? PhDrain : PhFixed;
            start_d   = 1'b1;
            restart_d = 1'b0;
          end
        end

        PhFixed: begin
          if (sweep_done) begin
            phase_d = lost_now ? PhDone : PhAssured;
            start_d = 1'b1;
          end
        end

        PhAssured: begin
          if (late_build) begin
            target_d  = PhFallback;
            hold_d    = 1'b1;
            abandon_d = 1'b1;
          end else if (sweep_done) begin
            phase_d = PhSurplus;
            start_d = 1'b1;
          end
        end

        PhSurplus: begin
          if (late_build) begin
            target_d  = PhFallback;
            hold_d    = 1'b1;
            abandon_d = 1'b1;
          end else if (surplus_done) begin
            phase_d = PhPack;
            start_d = 1'b1;
          end
        end

        // A map completed in the deadline cycle itself still counts as normal
        PhPack: begin
          if (map_complete) begin
            phase_d   = PhDone;
            start_d   = 1'b1;
            outcome_d = MapNormal;
          end else if (late_build) begin
            target_d  = PhFallback;
            hold_d    = 1'b1;
            abandon_d = 1'b1;
          end
        end

        PhFallback: begin
          if (map_complete) begin
            phase_d   = PhDone;
            start_d   = 1'b1;
            outcome_d = MapFallback;
          end
        end

        default: ;
      endcase
    end

    // Frame start
    if (accept) begin
      lost_d    = 1'b0;
      outcome_d = MapNone;
      if (phase_q inside {PhInit, PhIdle, PhDone}) begin
        phase_d   = PhDrain;
        start_d   = 1'b1;
        hold_d    = 1'b0;
        abandon_d = 1'b0;
        restart_d = 1'b0;
      end else if (phase_q == PhCommit && !hold_q && !commit_done) begin
        // The commit sweep runs to its end, then the new pass drains
        phase_d   = PhCommit;
        start_d   = 1'b0;
        hold_d    = 1'b0;
        abandon_d = 1'b1;
        restart_d = 1'b1;
      end else begin
        phase_d   = phase_q;
        target_d  = PhDrain;
        start_d   = 1'b0;
        hold_d    = 1'b1;
        abandon_d = 1'b1;
        restart_d = 1'b0;
      end
    end
  end

  // Sequence registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q   <= PhInit;
      target_q  <= PhIdle;
      start_q   <= 1'b1;
      hold_q    <= 1'b0;
      abandon_q <= 1'b0;
      lost_q    <= 1'b0;
      restart_q <= 1'b0;
      outcome_q <= MapNone;
    end else begin
      phase_q   <= phase_d;
      target_q  <= target_d;
      start_q   <= start_d;
      hold_q    <= hold_d;
      abandon_q <= abandon_d;
      lost_q    <= lost_d;
      restart_q <= restart_d;
      outcome_q <= outcome_d;
    end
  end

  // Frame registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_q   <= 1'b0;
      seen_q     <= 1'b0;
      frame_q    <= '0;
      last_map_q <= MapNone;
      cycle_q    <= '0;
    end else begin
      strobe_q <= accept;
      if (accept) begin
        seen_q     <= 1'b1;
        frame_q    <= fs_frame;
        last_map_q <= outcome_q;
        cycle_q    <= CycleW'(1);
      end else if (cycle_q != CycleMax) begin
        cycle_q <= cycle_q + CycleW'(1);
      end
    end
  end

  assign phase = phase_q;
  assign phase_start = start_q;
  assign strobe = strobe_q;
  assign abandon = abandon_q;
  assign intake_en = seen_q;
  assign frame = frame_q;
  assign last_map = last_map_q;
  assign pass_ctx = '{frame: frame_q[TagW-1:0], last_map: last_map_q};

  // The strobe cycle is cycle 0 of the new frame
  assign cycle = accept ? '0 : cycle_q;

  // Assertions
`ifndef SYNTHESIS
  function automatic logic legal_step(input phase_e from, input phase_e to);
    case (from)
      PhInit:     return to inside {PhIdle, PhDrain};
      PhIdle:     return to == PhDrain;
      PhDrain:    return to inside {PhCommit, PhFixed, PhDone};
      PhCommit:   return to inside {PhDrain, PhFixed, PhDone};
      PhFixed:    return to inside {PhAssured, PhDone, PhDrain};
      PhAssured:  return to inside {PhSurplus, PhFallback, PhDrain};
      PhSurplus:  return to inside {PhPack, PhFallback, PhDrain};
      PhPack:     return to inside {PhDone, PhFallback, PhDrain};
      PhFallback: return to inside {PhDone, PhDrain};
      PhDone:     return to == PhDrain;
      default:    return 1'b0;
    endcase
  endfunction

  // Previous cycle
  phase_e              prev_phase;
  logic                prev_abandon;
  logic                prev_accept;
  logic                prev_intake_en;
  logic   [FrameW-1:0] prev_fs_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_phase     <= PhInit;
      prev_abandon   <= 1'b0;
      prev_accept    <= 1'b0;
      prev_intake_en <= 1'b0;
      prev_fs_frame  <= '0;
    end else begin
      prev_phase     <= phase;
      prev_abandon   <= abandon;
      prev_accept    <= accept;
      prev_intake_en <= intake_en;
      prev_fs_frame  <= fs_frame;
    end
  end

  logic step_legal;

  assign step_legal = legal_step(prev_phase, phase);

  olv_seq_legal_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) phase != prev_phase |-> step_legal);

  olv_seq_start_on_change_a :
  assert property (@(posedge clk) disable iff (!rst_n) phase != prev_phase |-> phase_start);

  // A phase restarts in place only after an abandon
  olv_seq_start_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_start && phase == prev_phase && phase != PhInit |-> prev_abandon);

  olv_seq_intake_en_latch_a :
  assert property (@(posedge clk) disable iff (!rst_n) prev_intake_en |-> intake_en);

  // Other units take cycle 0 for the framer's strobe cycle
  olv_seq_cycle_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n) intake_en && cycle == '0 |-> accept);

  olv_seq_strobe_a :
  assert property (@(posedge clk) disable iff (!rst_n) strobe == prev_accept);

  olv_seq_frame_load_a :
  assert property (@(posedge clk) disable iff (!rst_n) strobe |-> frame == prev_fs_frame);

  olv_seq_no_phase_in_init_a :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> phase == PhInit);

  olv_seq_commit_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done |-> phase == PhCommit);

  olv_seq_sweep_done_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_done |-> phase inside {PhFixed, PhAssured, PhSurplus});

  olv_seq_surplus_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) surplus_done |-> phase == PhSurplus);

  olv_seq_map_complete_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_complete |-> phase inside {PhPack, PhFallback});
`endif

endmodule
