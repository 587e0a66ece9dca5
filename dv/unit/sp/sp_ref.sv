// Reference model of one surplus-round visit, written from the interface specification

package sp_ref;

  localparam longint unsigned DeficitMax = (64'd1 << 24) - 1;

  typedef struct {
    bit          probe;
    bit          drr;
    bit          alloc;
    int unsigned data;
    int unsigned deficit;
    bit          joins;
    bit          cut;
  } visit_t;

  typedef struct {
    bit          eligible;
    bit          monitor;
    int unsigned weight;
    int unsigned demand;
    int unsigned maximum;
    int unsigned words;
    bit          allocated;
    int unsigned poll_age;
    int unsigned deficit;
  } slot_t;

  // One visited slot: x = words, D = demand, M = maximum, w = weight, R = room, G = min_grant.
  // The open turn is set for the slot at the resume pointer in a finishing round when the round
  // it finishes was cut at that slot.
  function automatic visit_t visit(input slot_t slot, input int unsigned quantum,
                                   input int unsigned min_grant, input int unsigned poll_interval,
                                   input bit first_round, input bit open_turn,
                                   input int unsigned room, input int unsigned extras);
    visit_t result;
    longint unsigned allowance;
    longint unsigned want;
    longint unsigned grant;
    longint signed left_demand;
    longint signed left_max;

    result = '{default: 0};
    left_demand = longint'(slot.demand) - longint'(slot.words);
    left_max = longint'(slot.maximum) - longint'(slot.words);

    // A slot that is not eligible loses its deficit
    if (!slot.eligible) begin
      return result;
    end

    // Probe
    if (first_round && slot.monitor && slot.demand == 0 && slot.maximum > 0 && !slot.allocated &&
        slot.poll_age >= poll_interval) begin
      result.probe = 1;
      want = (min_grant < slot.maximum) ? min_grant : slot.maximum;
      result.deficit = slot.deficit;
      if (want + extras <= room) begin
        result.alloc = 1;
        result.data  = int'(want);
      end
      return result;
    end

    // Neither probe nor DRR: the deficit is dropped
    if (slot.weight == 0 || left_demand <= 0 || left_max <= 0) begin
      return result;
    end

    // DRR want, from the deficit alone on an open turn that is still owed at least G
    result.drr = 1;
    if (open_turn && slot.deficit > 0 && slot.deficit >= min_grant) begin
      allowance = slot.deficit;
    end else begin
      allowance = longint'(slot.deficit) + longint'(slot.weight) * longint'(quantum);
    end
    if (allowance > DeficitMax) allowance = DeficitMax;
    want = allowance;
    if (longint'(want) > left_demand) want = left_demand;
    if (longint'(want) > left_max) want = left_max;

    if (want + extras <= room) begin
      grant = want;
    end else begin
      result.cut = 1;
      // A cut leaves at least a minimum grant owed, so the open turn never serves less
      if (room < extras || want < 2 * longint'(min_grant)) begin
        grant = 0;
      end else begin
        grant = (want - min_grant < room - extras) ? want - min_grant : room - extras;
      end
      if (grant < min_grant) begin
        grant = 0;
      end
    end
    result.alloc = grant > 0;
    result.data  = int'(grant);

    if (longint'(grant) == left_demand || longint'(grant) == left_max) begin
      result.deficit = 0;
    end else begin
      result.deficit = int'(allowance - grant);
    end
    result.joins = left_demand - longint'(grant) > 0 && left_max - longint'(grant) > 0;
    return result;
  endfunction

  // Round quantum, sized from the room R, pending extras E and weight sum W at the start of the
  // round: G when W = 0, otherwise the larger of ceil((R - E) / W) and G, where R - E is 0 when
  // E exceeds R
  function automatic int unsigned round_quantum(input int unsigned room, input int unsigned extras,
                                                input int unsigned weight_sum,
                                                input int unsigned min_grant);
    longint unsigned left;
    longint unsigned share;
    if (weight_sum == 0) return min_grant;
    left  = (extras < room) ? longint'(room) - longint'(extras) : 0;
    share = left / longint'(weight_sum);
    if (share * weight_sum < left) share++;
    return (share > min_grant) ? int'(share) : min_grant;
  endfunction

  // Max-min fair split of a total among slots with weights and caps (water filling): every slot
  // gets its weight times one level, or its cap when that is lower
  function automatic void fair_split(input int unsigned weight[], input int unsigned cap[],
                                     input longint unsigned total, output real share[]);
    bit capped[];
    real level;
    real left;
    real weight_left;
    bit changed;

    share  = new[weight.size()];
    capped = new[weight.size()];
    foreach (share[index]) begin
      share[index]  = 0.0;
      capped[index] = weight[index] == 0 || cap[index] == 0;
    end
    do begin
      left = real'(total);
      weight_left = 0.0;
      foreach (weight[index]) begin
        if (capped[index]) left -= (weight[index] == 0) ? 0.0 : real'(cap[index]);
        else weight_left += real'(weight[index]);
      end
      level   = (weight_left > 0.0) ? left / weight_left : 0.0;
      changed = 0;
      foreach (weight[index]) begin
        if (!capped[index] && real'(weight[index]) * level > real'(cap[index])) begin
          capped[index] = 1;
          changed = 1;
        end
      end
    end while (changed);
    foreach (share[index]) begin
      if (weight[index] == 0) share[index] = 0.0;
      else if (capped[index]) share[index] = real'(cap[index]);
      else share[index] = real'(weight[index]) * level;
    end
  endfunction

endpackage
