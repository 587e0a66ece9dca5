// Surplus grant of one slot once its extras and the room are known

module olv_sp_grant
  import olv_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    parameter olv_config_t Config = DefaultConfig
    // verilator lint_on UNUSEDPARAM
) (
    // Clock and reset of the checks only
    input  logic                     clk,
    input  logic                     rst_n,
    input  sp_offer_t                offer,
    input  logic      [DeficitW-1:0] deficit,
    input  room_t                    room,
    input  logic      [   WordW-1:0] min_grant,
    output sp_grant_t                grant
);

  typedef struct packed {
    logic [DeficitW-1:0] deficit;
    logic                again;
  } outcome_t;

  // Deficit left and whether the slot stays in the rounds, for a grant of the given size
  function automatic outcome_t outcome(
      input logic [DeficitW-1:0] allowance, input logic [WordW-1:0] rem_demand,
      input logic [WordW-1:0] rem_max, input logic [WordW-1:0] words);
    logic exhausted;
    exhausted = words == rem_demand || words == rem_max;
    return
    '{
        deficit: exhausted ? '0 : allowance - DeficitW'(words),
        again: rem_demand > words && rem_max > words
    }
    ;
  endfunction

  logic                 fits;
  logic     [WordW-1:0] owed_cap;
  logic                 room_below_cap;
  logic                 cut_ok;
  logic     [WordW-1:0] size;
  outcome_t             whole;
  outcome_t             by_room;
  outcome_t             by_cap;
  outcome_t             none;
  outcome_t             chosen;

  // Room check
  assign fits = room.avail >= offer.want;

  // A cut keeps at least one minimum grant owed, so the open turn that follows never has to
  // serve less than the minimum grant. A cut grant is below the want and so below both
  // remainders, which leaves only the minimum grant to compare.
  assign owed_cap = (offer.want > min_grant) ? offer.want - min_grant : '0;
  assign room_below_cap = room.avail < owed_cap;
  assign cut_ok = room_below_cap ? (room.avail >= min_grant) : (owed_cap >= min_grant);

  // The outcome of each size is worked out apart and the room only picks one, so that no carry
  // chain waits for the room compare
  assign whole   = outcome(offer.allowance, offer.rem_demand, offer.rem_max, offer.want);
  assign by_room = outcome(offer.allowance, offer.rem_demand, offer.rem_max, room.avail);
  assign by_cap  = outcome(offer.allowance, offer.rem_demand, offer.rem_max, owed_cap);
  assign none    = outcome(offer.allowance, offer.rem_demand, offer.rem_max, '0);

  always_comb begin
    size   = '0;
    chosen = none;
    if (room.room_ok) begin
      if (fits) begin
        size   = offer.want;
        chosen = whole;
      end else if (cut_ok) begin
        size   = room_below_cap ? room.avail : owed_cap;
        chosen = room_below_cap ? by_room : by_cap;
      end
    end
  end

  always_comb begin
    grant = '0;
    if (offer.probe) begin
      grant.alloc = room.room_ok && fits;
      grant.data = (room.room_ok && fits) ? offer.want : '0;
      grant.deficit = deficit;
    end else if (offer.eligible) begin
      grant.alloc = size != '0;
      grant.data = size;
      grant.deficit = chosen.deficit;
      grant.again = chosen.again;
      grant.cut = !(room.room_ok && fits);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // The grant logic holds no state, so the checks are sampled on the parent's clock and held off
  // in reset. Immediate checks would fire at time 0 on a random start, before reset is applied.
  logic known;
  assign known = !$isunknown({offer.eligible, offer.probe, grant.alloc});

  olv_sp_grant_exclusive_a :
  assert property (@(posedge clk) disable iff (!rst_n) known |-> !(offer.eligible && offer.probe));

  olv_sp_grant_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && offer.eligible |-> grant.data == '0 || (room.room_ok && grant.data <= room.avail));

  olv_sp_grant_minimum_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && offer.eligible |-> !grant.cut || grant.data == '0 || grant.data >= min_grant);

  olv_sp_grant_want_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && offer.eligible |-> grant.data <= offer.want);

  olv_sp_grant_whole_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && offer.eligible |-> grant.cut || grant.data == offer.want);

  olv_sp_grant_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    known && !offer.eligible && !offer.probe |-> grant == '0);
`endif

endmodule
