// Surplus grant of one slot once its extras and the room are known
//
// The fit half runs in the first cycle of the charge step. It takes the candidate from the
// allowance, raises it to the smallest record that passes the minimum grant once the allowance
// reaches half that record, and checks whether a cut to the room left after the extras would still
// pass. The grant half, in the second cycle, picks the outcome (held below the minimum grant,
// granted whole, cut to what fits, or passed by when no record of the slot fits) and the signed
// deficit that stays, which is a debt after a raise. A slot left at its maximum with demand keeps
// its deficit at the start of the rounds, or this pass's excess over it when that is larger and at
// most half the maximum. The deficit is not on the room loop.

module olv_sp_grant
  import olv_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    parameter olv_config_t Config = DefaultConfig
    // verilator lint_on UNUSEDPARAM
) (
    // Clock and reset of the checks only
    input logic clk,
    input logic rst_n,

    // Fit, first cycle
    input  sp_offer_t offer,
    input  room_t     room,
    output sp_fit_t   fit,

    // Grant, second cycle
    input  sp_fit_t                  fit_q,
    input  room_t                    room_q,
    input  logic                     fits_q,
    input  logic      [DeficitW-1:0] deficit,
    input  logic      [DeficitW-1:0] deficit_start,
    input  logic      [   WordW-1:0] max_words,
    input  logic                     keep_reserve,
    input  logic                     keep_ok,
    input  logic      [   WordW-1:0] keep_words,
    output sp_grant_t                grant,

    // The charge step takes the grant, for the checks only
    input logic fire
);

  localparam int unsigned FracShift = FracW;

  logic                        negative;
  record_test_t                record_tested;
  logic         [   WordW-1:0] least;
  logic                        least_whole;
  logic         [   WordW-1:0] whole_words;
  logic         [     WordW:0] half_words;
  logic                        take_all;
  logic                        reach_least;
  logic                        half_least;
  logic                        raise;
  logic         [   WordW-1:0] cut_words;
  logic         [   WordW-1:0] taken;
  logic         [DeficitW-1:0] left;
  logic         [DeficitW-1:0] start;
  logic         [DeficitW-1:0] half_max;
  logic         [  DeficitW:0] excess;
  logic         [DeficitW-1:0] max_cap;
  logic         [DeficitW-1:0] whole_cap;
  logic         [DeficitW-1:0] whole_left;
  logic         [DeficitW-1:0] kept;

  // Candidate and minimum-grant test; a candidate equal to the lesser remainder takes the whole
  // remaining demand or maximum. A candidate passes exactly when it reaches the smallest record,
  // and after the raise exactly when the allowance reaches half of it. The want is one select
  // behind the compares. A held slot wants its smallest record, which it is not granted. The
  // allowance saturates within the word range, so it is never over it.
  assign negative = offer.allowance[DeficitW-1];
  assign whole_words = offer.allowance[DeficitW-2:FracShift];
  assign half_words = offer.allowance[DeficitW-2:FracShift-1];
  assign record_tested = record_test(
      negative, 1'b0, whole_words, half_words, offer.need, offer.rem_least
  );
  assign least = record_tested.least;
  assign least_whole = record_tested.least_whole;
  assign take_all = record_tested.take_all;
  assign reach_least = record_tested.reach_least;
  assign half_least = record_tested.half_least;
  assign raise = half_least && !reach_least;

  always_comb begin
    fit = '0;
    if (offer.probe) begin
      fit.want = offer.probe_words;
    end else if (offer.eligible) begin
      fit.want = take_all ? offer.rem_least : reach_least ? whole_words : least;
      fit.exhausted = take_all || (raise && least_whole);
      fit.pass = half_least;
      fit.cut_ok = room.room_ok && (room.avail >= offer.need) && (room.avail != '0);
    end
  end

  // Held, whole or cut
  assign cut_words = fit_q.cut_ok ? room_q.avail : '0;
  assign taken = keep_reserve ? keep_words : fits_q ? fit_q.want : cut_words;
  assign left = offer.allowance - DeficitW'({taken, FracShift'(0)});

  // At the maximum with demand left, the rest beyond the deficit the rounds started with is this
  // pass's excess. It is kept when it is at most half the maximum and above that deficit, so a
  // share just below the maximum is made up in the next frame while a capped T-CONT never banks
  // more than one pass's excess. A starting debt counts as 0 here. A whole grant of the demand
  // clears the deficit once the record reaches G but keeps a debt, and below G keeps up to one
  // more such grant. The excess takes one more bit, so that a debt less the start cannot wrap.
  assign start = deficit_start[DeficitW-1] ? '0 : deficit_start;
  assign half_max = DeficitW'({max_words, (FracShift - 1)'(0)});
  assign excess = (DeficitW + 1)'(signed'(left)) - (DeficitW + 1)'(start);
  assign max_cap = (signed'(excess) <= signed'((DeficitW + 1)'(half_max)) &&
      signed'(excess) > signed'((DeficitW + 1)'(start))) ? excess[DeficitW-1:0] : start;

  always_comb begin
    if (offer.stop_at_max) begin
      whole_cap = max_cap;
    end else begin
      whole_cap = (fit_q.want >= offer.need) ? '0 : DeficitW'({fit_q.want, FracShift'(0)});
    end
  end
  assign whole_left = (signed'(left) < signed'(whole_cap)) ? left : whole_cap;

  // A slot that its maximum has stopped with demand left gathers its quantum under the same rule.
  // Such a slot has no candidate, so its left is the whole allowance.
  assign kept = offer.stop_at_max ? whole_left : deficit;

  always_comb begin
    grant = '0;
    if (offer.probe) begin
      grant.alloc = fits_q && !keep_reserve;
      grant.data = grant.alloc ? fit_q.want : '0;
      grant.deficit = deficit;
    end else if (offer.eligible) begin
      if (!fit_q.pass) begin
        grant.held = 1'b1;
        grant.deficit = offer.allowance;
        grant.again = 1'b1;
      end else if (keep_reserve && keep_ok) begin
        // Cut down to leave the reserve; unlike a cut, the round goes on
        grant.alloc = 1'b1;
        grant.data = keep_words;
        grant.deficit = left;
        grant.again = 1'b1;
      end else if (keep_reserve) begin
        // Passed by to keep the reserve, as for want of room
        grant.unfit   = 1'b1;
        grant.deficit = offer.allowance;
      end else if (fits_q) begin
        grant.alloc = 1'b1;
        grant.data = fit_q.want;
        grant.deficit = fit_q.exhausted ? whole_left : left;
        grant.again = !fit_q.exhausted;
      end else if (fit_q.cut_ok) begin
        grant.cut = 1'b1;
        grant.alloc = 1'b1;
        grant.data = cut_words;
        grant.deficit = left;
        grant.again = 1'b1;
      end else begin
        // No record fits in the room left, which only falls in a pass, so the slot keeps its
        // allowance and sits out the later rounds' sums
        grant.unfit   = 1'b1;
        grant.deficit = offer.allowance;
      end
    end else if (offer.keep) begin
      grant.deficit = kept;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // The grant logic holds no state, so the checks are sampled on the parent's clock and held off
  // in reset. Immediate checks would fire at time 0 on a random start, before reset is applied.
  // The fit registers hold the slot in the offer register only while the charge step is busy
  // with it, so most checks look at the cycle that takes the grant.
  logic known;
  assign known = !$isunknown({offer.eligible, offer.probe, grant.alloc, fire}) && fire;

  olv_sp_grant_exclusive_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {offer.eligible, offer.probe}
  ) |-> !(offer.eligible && offer.probe));

  olv_sp_grant_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && offer.eligible |-> grant.data == '0 || (room_q.room_ok && grant.data <= room_q.avail));

  // A held candidate never allocates and keeps its whole allowance, which is below half the
  // smallest record
  longint allowance_value;
  assign allowance_value = longint'(signed'(offer.allowance));

  olv_sp_grant_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && grant.held |-> !grant.alloc && grant.data == '0 && grant.deficit == offer.allowance
        && 2 * allowance_value < 256 * longint'(least));

  // The split compares match compares against the smallest record taken whole
  olv_sp_grant_least_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    offer.eligible |-> least != '0 && least <= offer.rem_least
        && (least >= offer.need || least == offer.rem_least)
        && least_whole == (least == offer.rem_least)
        && reach_least == (!negative && whole_words >= least)
        && half_least == (!negative && half_words >= (WordW + 1)'(least)));

  // A candidate below the smallest record is raised to it
  olv_sp_grant_raise_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && offer.eligible && fit_q.pass |-> longint'(fit_q.want) ==
        (allowance_value >= 256 * longint'(offer.rem_least) ? longint'(offer.rem_least)
            : allowance_value >= 256 * longint'(least) ? allowance_value / 256
            : longint'(least)));

  // Every surplus grant passes the minimum-grant test on the record
  olv_sp_grant_minimum_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && offer.eligible && grant.alloc |-> grant.data >= offer.need
        || grant.data == offer.rem_least);

  olv_sp_grant_want_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && offer.eligible |-> grant.data <= fit_q.want && fit_q.want <= offer.rem_least);

  olv_sp_grant_whole_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && offer.eligible && !grant.cut && !grant.held && !grant.unfit && !keep_reserve |->
        grant.data == fit_q.want);

  // A grant cut down for the reserve is below the candidate and passes the test on the record
  olv_sp_grant_keep_down_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && offer.eligible && keep_reserve && grant.alloc |-> !grant.cut && grant.again
        && grant.data == keep_words && grant.data < fit_q.want && grant.data != '0
        && grant.data >= offer.need);

  // A cut grants all that is left after the extras. A slot is passed by only when no record of
  // it fits there or to keep the reserve, and keeps its allowance.
  olv_sp_grant_cut_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && grant.cut |-> grant.alloc && grant.data == room_q.avail && room_q.room_ok
        && grant.data != '0 && grant.data >= offer.need);

  olv_sp_grant_unfit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && grant.unfit |-> !grant.alloc && !grant.cut && !grant.held && !grant.again
        && fit_q.pass && grant.deficit == offer.allowance
        && (keep_reserve || !fits_q && (!room_q.room_ok || room_q.avail < offer.need
        || room_q.avail == '0)));

  // What a slot at its maximum keeps of a rest: the rest up to the starting deficit (0 for a
  // debt), or this pass's excess over it when that is larger and at most half the maximum
  function automatic longint kept_of(input longint left_over);
    longint owed;
    longint over;
    owed = (deficit_start[DeficitW-1]) ? 0 : longint'(deficit_start);
    over = left_over - owed;
    if (left_over <= owed) return left_over;
    if (over > owed && 2 * over <= 256 * longint'(max_words)) return over;
    return owed;
  endfunction

  longint rest;
  longint deficit_value;
  longint kept_rest;
  longint kept_allowance;
  assign rest = allowance_value - 256 * longint'(grant.data);
  assign deficit_value = longint'(signed'(grant.deficit));
  assign kept_rest = kept_of(rest);
  assign kept_allowance = kept_of(allowance_value);

  olv_sp_grant_deficit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && offer.eligible && !grant.held && !grant.unfit && grant.data != offer.rem_least |->
        deficit_value == rest);

  // A whole remainder of the maximum with demand left keeps no more than its rest and its bound;
  // one of the demand keeps only a debt on a record that reaches G and otherwise keeps at most
  // one more such grant
  olv_sp_grant_whole_deficit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && offer.eligible && grant.alloc && grant.data == offer.rem_least |->
        deficit_value <= rest
        && (offer.stop_at_max ? deficit_value == kept_rest
            : grant.data >= offer.need ? deficit_value == ((rest < 0) ? rest : 0)
            : deficit_value == ((rest < 256 * longint'(grant.data)) ? rest
                : 256 * longint'(grant.data))));

  // A raise leaves a debt of at most half the record
  olv_sp_grant_debt_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && offer.eligible && grant.alloc |-> 2 * rest >= -256 * longint'(grant.data));

  // A slot stopped at its maximum with demand left gathers under the same rule, and any other
  // stopped slot keeps its deficit
  olv_sp_grant_keep_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && offer.keep |-> !grant.alloc && (offer.stop_at_max
        ? deficit_value == kept_allowance
        : grant.deficit == deficit));

  olv_sp_grant_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && !offer.eligible && !offer.probe |->
        grant == (offer.keep ? sp_grant_t
'{deficit: kept, default: '0}
  : '0));
`endif

endmodule
