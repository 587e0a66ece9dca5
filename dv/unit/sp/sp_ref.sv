// Reference of the surplus rounds: one visit, the quanta of the rounds and the carried level

package sp_ref;

  // Quanta, levels, deficits and allowances are in 1/256 of a word. Deficits and allowances are
  // signed, and a negative one is a debt.
  localparam longint unsigned UnitMax = (64'd1 << 24) - 1;
  localparam longint unsigned WordMax = (64'd1 << 16) - 1;

  typedef struct {
    bit          eligible;
    bit          monitor;
    int unsigned weight;
    int unsigned demand;
    int unsigned maximum;
    int unsigned words;
    bit          allocated;
    int unsigned poll_age;
    int          deficit;
    int          deficit_start;
  } slot_t;

  // Which case of k(r) set the deficit of a slot at its maximum with demand left
  typedef enum int unsigned {
    KeptNone,
    KeptRest,
    KeptExcess,
    KeptStartSmallExcess,
    KeptStartLargeExcess
  } kept_e;

  localparam int unsigned NumKept = 5;

  typedef struct {
    bit          probe;
    bit          open;
    bit          held;
    bit          alloc;
    int unsigned data;
    int          allowance;
    int          deficit;
    bit          raised;
    bit          joins;
    bit          cut;
    bit          unfit;
    kept_e       kept;
  } visit_t;

  function automatic longint unsigned saturate(input longint unsigned value);
    return (value > UnitMax) ? UnitMax : value;
  endfunction

  function automatic longint signed saturate_signed(input longint signed value);
    return (value > longint'(UnitMax)) ? longint'(UnitMax) : value;
  endfunction

  function automatic longint unsigned least(input longint unsigned first,
                                            input longint unsigned second);
    return (first < second) ? first : second;
  endfunction

  // Words left to a slot under its demand and under its maximum, floored at 0
  function automatic longint unsigned demand_left(input slot_t slot);
    return (slot.demand > slot.words) ? slot.demand - slot.words : 0;
  endfunction

  function automatic longint unsigned maximum_left(input slot_t slot);
    return (slot.maximum > slot.words) ? slot.maximum - slot.words : 0;
  endfunction

  function automatic bit open_for_surplus(input slot_t slot);
    return slot.eligible && slot.weight > 0 && demand_left(slot) > 0 && maximum_left(slot) > 0;
  endfunction

  // Allowance of a slot at a quantum or level, saturating above
  function automatic longint signed allowance_at(input int deficit, input int unsigned weight,
                                                 input longint unsigned quantum);
    longint product = longint'(weight) * longint'(quantum);
    if (product > longint'(UnitMax)) product = longint'(UnitMax);
    return saturate_signed(longint'(deficit) + product);
  endfunction

  // c(A) = min(floor(A / 256), D - x, M - x), or 0 for a debt
  function automatic longint unsigned candidate(input slot_t slot, input longint signed allowance);
    if (allowance < 0) return 0;
    return least(longint'(allowance) / 256, least(demand_left(slot), maximum_left(slot)));
  endfunction

  // The minimum grant is tested on the record x + c, unless c takes the rest of D or M
  function automatic bit passes(input slot_t slot, input longint unsigned words,
                                input int unsigned min_grant);
    if (words == 0) return 0;
    return longint'(slot.words) + words >= min_grant || words == demand_left(
        slot
    ) || words == maximum_left(
        slot
    );
  endfunction

  // Smallest record that passes the minimum-grant test: m = min(G - x, D - x, M - x), or 1 once
  // x has reached G
  function automatic longint unsigned smallest_record(input slot_t slot,
                                                      input int unsigned min_grant);
    if (slot.words >= min_grant) return 1;
    return least(min_grant - slot.words, least(demand_left(slot), maximum_left(slot)));
  endfunction

  // The candidate after the raise: one that fails the test is raised to m once 2 A >= 256 m
  function automatic longint unsigned raised_candidate(input slot_t slot,
                                                       input longint signed allowance,
                                                       input int unsigned min_grant);
    longint unsigned words = candidate(slot, allowance);
    longint unsigned record;
    if (passes(slot, words, min_grant)) return words;
    record = smallest_record(slot, min_grant);
    if (record > 0 && 2 * allowance >= 256 * longint'(record)) return record;
    return words;
  endfunction

  // d_s as k(r) takes it: 0 when it is a debt
  function automatic longint signed start_owed(input slot_t slot);
    return (slot.deficit_start < 0) ? 0 : longint'(slot.deficit_start);
  endfunction

  // k(r): what a slot at its maximum with demand left keeps of a rest r. Past d_s, the excess of
  // the pass is kept when it is above d_s and at most half the maximum, and d_s otherwise.
  function automatic kept_e kept_case(input slot_t slot, input longint signed rest);
    longint signed start = start_owed(slot);
    longint signed excess;
    if (rest <= start) return KeptRest;
    excess = rest - start;
    if (excess <= start) return KeptStartSmallExcess;
    if (2 * excess > 256 * longint'(slot.maximum)) return KeptStartLargeExcess;
    return KeptExcess;
  endfunction

  function automatic longint signed kept_at_maximum(input slot_t slot, input longint signed rest);
    kept_e kept = kept_case(slot, rest);
    if (kept == KeptRest) return rest;
    if (kept == KeptExcess) return rest - start_owed(slot);
    return start_owed(slot);
  endfunction

  // One visited slot of a surplus round. The room is R before the visit and the extras are the
  // cost of a first allocation to this slot beyond its data words. The open turn is set for the
  // slot at the resume pointer of a finishing round whose round was cut at that slot.
  function automatic visit_t visit(input slot_t slot, input longint unsigned quantum,
                                   input int unsigned min_grant, input int unsigned poll_interval,
                                   input bit first_round, input bit open_turn,
                                   input longint unsigned room, input longint unsigned extras);
    visit_t result;
    longint signed allowance;
    longint unsigned words;
    longint unsigned grant;
    longint signed rest;
    bit whole;

    result = '{kept: KeptNone, default: 0};
    if (!slot.eligible) return result;

    // Probe
    if (first_round && slot.monitor && slot.demand == 0 && slot.maximum > 0 && !slot.allocated &&
        slot.poll_age >= poll_interval) begin
      result.probe = 1;
      result.deficit = slot.deficit;
      words = least(min_grant, slot.maximum);
      if (words + extras <= room) begin
        result.alloc = 1;
        result.data  = int'(words);
      end
      return result;
    end

    allowance = open_turn ? longint'(slot.deficit) : allowance_at(slot.deficit, slot.weight, quantum);

    // A slot stopped at its maximum with demand left keeps k(A). Any other stopped slot keeps
    // what it is owed, unless its weight is 0.
    if (!open_for_surplus(slot)) begin
      if (slot.weight == 0) result.deficit = 0;
      else if (maximum_left(slot) == 0 && demand_left(slot) > 0) begin
        result.deficit = int'(kept_at_maximum(slot, allowance));
        result.kept = kept_case(slot, allowance);
      end else result.deficit = slot.deficit;
      return result;
    end

    result.open = 1;
    result.allowance = int'(allowance);
    words = raised_candidate(slot, allowance, min_grant);
    result.raised = words != candidate(slot, allowance);

    if (!passes(slot, words, min_grant)) begin
      result.held = 1;
      result.deficit = int'(allowance);
      result.joins = 1;
      return result;
    end
    if (words + extras <= room) begin
      grant = words;
    end else begin
      grant = (room < extras) ? 0 : room - extras;
      if (longint'(slot.words) + grant < min_grant) grant = 0;

      // No record fits in what is left: passed by with the allowance, out of the next sums
      if (grant == 0) begin
        result.unfit   = 1;
        result.deficit = int'(allowance);
        return result;
      end
      result.cut = 1;
    end
    result.alloc = 1;
    result.data = int'(grant);

    // A whole grant of the maximum with demand left keeps k of the rest. One of the demand clears
    // the deficit once the record meets G, though a debt stays, and below G keeps up to one more
    // such grant.
    rest = allowance - 256 * longint'(grant);
    if (grant == maximum_left(slot) && demand_left(slot) > grant) begin
      result.kept = kept_case(slot, rest);
      rest = kept_at_maximum(slot, rest);
    end else if (grant == demand_left(slot)) begin
      whole = longint'(slot.words) + grant >= min_grant;
      if (whole) rest = (rest < 0) ? rest : 0;
      else if (rest > 256 * longint'(grant)) rest = 256 * longint'(grant);
    end
    result.deficit = int'(rest);
    result.joins   = demand_left(slot) > grant && maximum_left(slot) > grant;
    return result;
  endfunction

  // What a slot whose candidate at level L passes the minimum-grant test adds to F: its allowance
  // at L with its fraction, or its record when the candidate was raised, up to its remaining
  // words
  function automatic longint unsigned level_share(input slot_t slot,
                                                  input longint signed level_allowance,
                                                  input longint unsigned level_words);
    longint signed share = level_allowance;
    if (share < 256 * longint'(level_words)) share = 256 * longint'(level_words);
    return least(longint'(share), 256 * least(demand_left(slot), maximum_left(slot)));
  endfunction

  // Quantum of the first fresh round, from the carried level L and the sums of the assured sweep.
  // F is in 1/256 of a word.
  function automatic longint unsigned first_quantum(
      input longint unsigned level, input longint unsigned room, input longint unsigned extras,
      input longint unsigned weight_sum, input longint signed deficit_sum,
      input longint unsigned level_words, input longint unsigned level_weight,
      input longint unsigned level_extras);
    longint unsigned need;
    longint unsigned step;
    longint signed   spare;

    need = 256 * level_extras + level_words;
    if (level > 0 && level_weight > 0) begin
      if (need <= 256 * room) return saturate(level + (256 * room - need) / level_weight);
      step = (need - 256 * room + level_weight - 1) / level_weight;
      return (step >= level) ? 0 : level - step;
    end
    if (level > 0 && need <= 256 * room) return level;
    if (weight_sum == 0) return 0;
    spare = 256 * (longint'(room) - longint'(extras)) - deficit_sum;
    return (spare <= 0) ? 0 : saturate(unsigned'(spare) / weight_sum);
  endfunction

  // Which of the four rules sized the first fresh round
  typedef enum int unsigned {
    RuleStepUp,
    RuleStepDown,
    RuleStay,
    RuleFallback
  } first_rule_e;

  function automatic first_rule_e first_rule(
      input longint unsigned level, input longint unsigned room, input longint unsigned level_words,
      input longint unsigned level_weight, input longint unsigned level_extras);
    if (level > 0 && level_weight > 0) begin
      return (256 * level_extras + level_words <= 256 * room) ? RuleStepUp : RuleStepDown;
    end
    if (level > 0 && 256 * level_extras + level_words <= 256 * room) return RuleStay;
    return RuleFallback;
  endfunction

  // A slot open after its visit has extras set aside for the next round when its candidate on its
  // deficit alone, after the raise, passes the minimum-grant test
  function automatic bit owes_next_round(input slot_t slot, input int unsigned min_grant);
    return open_for_surplus(slot) &&
        passes(slot, raised_candidate(slot, slot.deficit, min_grant), min_grant);
  endfunction

  // Quantum of every fresh round after the first, with a word for each slot counted in W
  function automatic longint unsigned later_quantum(
      input longint unsigned room, input longint unsigned extras, input longint unsigned weight_sum,
      input longint unsigned count);
    if (weight_sum == 0 || extras >= room + count) return 0;
    return saturate(256 * (room + count - extras) / weight_sum);
  endfunction

  // The last fresh round that a pass can run has a quantum of at least 256 G
  function automatic longint unsigned last_round_quantum(input longint unsigned quantum,
                                                         input int unsigned min_grant);
    return (quantum < 256 * longint'(min_grant)) ? saturate(256 * longint'(min_grant)) : quantum;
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
