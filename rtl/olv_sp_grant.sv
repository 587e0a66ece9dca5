// Surplus grant of one slot once its extras and the room are known

module olv_sp_grant
  import olv_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    parameter olv_config_t Config = DefaultConfig
    // verilator lint_on UNUSEDPARAM
) (
    input  sp_offer_t                offer,
    input  logic      [DeficitW-1:0] deficit,
    input  room_t                    room,
    input  logic      [   WordW-1:0] min_grant,
    output sp_grant_t                grant
);

  logic             fits;
  logic [WordW-1:0] owed_cap;
  logic [WordW-1:0] cut_size;
  logic [WordW-1:0] size;
  logic             exhausted;

  // Room check
  assign fits = room.avail >= offer.want;

  // A cut keeps at least one minimum grant owed, so the open turn that follows never has to
  // serve less than the minimum grant. A cut grant is below the want and so below both
  // remainders, which leaves only the minimum grant to compare.
  assign owed_cap = (offer.want > min_grant) ? offer.want - min_grant : '0;
  assign cut_size = (room.avail < owed_cap) ? room.avail : owed_cap;

  always_comb begin
    size = '0;
    if (room.room_ok) begin
      if (fits) begin
        size = offer.want;
      end else if (cut_size >= min_grant) begin
        size = cut_size;
      end
    end
  end

  assign exhausted = size == offer.rem_demand || size == offer.rem_max;

  always_comb begin
    grant = '0;
    if (offer.probe) begin
      grant.alloc = room.room_ok && fits;
      grant.data = (room.room_ok && fits) ? offer.want : '0;
      grant.deficit = deficit;
    end else if (offer.eligible) begin
      grant.alloc = size != '0;
      grant.data = size;
      grant.deficit = exhausted ? '0 : offer.allowance - DeficitW'(size);
      grant.again = offer.rem_demand > size && offer.rem_max > size;
      grant.cut = !(room.room_ok && fits);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({offer.eligible, offer.probe, grant.alloc})) begin
      olv_sp_grant_exclusive_a : assert final (!(offer.eligible && offer.probe));
      if (offer.eligible) begin
        olv_sp_grant_room_a :
        assert final (grant.data == '0 || (room.room_ok && grant.data <= room.avail));
        olv_sp_grant_minimum_a :
        assert final (!grant.cut || grant.data == '0 || grant.data >= min_grant);
        olv_sp_grant_want_a : assert final (grant.data <= offer.want);
        olv_sp_grant_whole_a : assert final (grant.cut || grant.data == offer.want);
      end
      if (!offer.eligible && !offer.probe) begin
        olv_sp_grant_idle_a : assert final (grant == '0);
      end
    end
  end
`endif

endmodule
