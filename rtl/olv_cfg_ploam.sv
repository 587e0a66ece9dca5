// PLOAMu request table
//
// A small table of ONUs with a PLOAMu request. A request is taken one cycle after its APB write,
// so that a write in the first cycle of a frame lands together with the strobe and is not armed
// by it. Every strobe first retires the requests charged in the map that just ended, by that
// map's outcome, and then arms all entries, which makes them pending for the sweep. While the
// fixed sweep runs we watch its T-CONT and ONU reads, and when it ends we withdraw every armed
// request whose ONU showed no eligible T-CONT that can open a burst, since no pass will ever
// charge it.

module olv_cfg_ploam
  import olv_pkg::*;
#(
    parameter olv_config_t Config = DefaultConfig
) (
    input logic clk,
    input logic rst_n,

    // Frame sequence
    input phase_e      phase,
    input logic        strobe,
    input map_status_e last_map,

    // APB requests
    input  logic            req_valid,
    input  logic [OnuW-1:0] req_onu,
    output logic            req_ok,

    // Reads of the fixed sweep
    input logic                tc_rvalid,
    // verilator lint_off UNUSEDSIGNAL
    input tc_conf_t            tc_live,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [OnuW-1:0] onu_addr,
    input logic                onu_rvalid,
    input logic                onu_live_active,

    // Sweep
    input  logic [OnuW-1:0] sw_onu,
    output logic            sw_pending,
    input  logic            sw_charge,
    input  logic            sw_fixed,

    // Packer
    input  logic [OnuW-1:0] pk_onu,
    output logic            pk_charged,
    output logic            pk_charged_fixed
);

  localparam int unsigned Depth = Config.ploam_depth;
  localparam bit HasHints = (Config.build == BuildCo);

  typedef struct packed {
    logic            valid;
    logic [OnuW-1:0] onu;
    logic            armed;
    logic            charged;
    logic            charged_fixed;
    logic            renewed;
    logic            has_opener;
    logic            active;
  } entry_t;

  entry_t [Depth-1:0] table_q;

  // Request lookup
  logic   [Depth-1:0] retire;
  logic   [Depth-1:0] req_hit;
  logic   [Depth-1:0] free;
  logic               full;

  for (genvar index = 0; index < Depth; index++) begin : g_req_hit
    assign req_hit[index] = table_q[index].valid && (table_q[index].onu == req_onu);
    assign free[index] = !table_q[index].valid;
  end

  // A request in the strobe cycle comes after the strobe, so it may take an entry retiring now
  assign full   = ((free | (strobe ? retire : '0)) == '0);
  assign req_ok = (32'(req_onu) < Config.num_onu) && ((req_hit != '0) || !full);

  // Delayed request
  logic            take_q;
  logic [OnuW-1:0] take_onu_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q     <= 1'b0;
      take_onu_q <= '0;
    end else begin
      take_q     <= req_valid && req_ok;
      take_onu_q <= req_onu;
    end
  end

  logic [Depth-1:0] take_hit;
  logic [Depth-1:0] take_new;

  for (genvar index = 0; index < Depth; index++) begin : g_take_hit
    assign take_hit[index] = take_q && table_q[index].valid && (table_q[index].onu == take_onu_q);
  end

  // Lowest free entry
  assign take_new = (take_q && (take_hit == '0)) ? (free & (~free + Depth'(1))) : '0;

  // Reads of the fixed sweep
  //
  // An ONU read returns ReadLatency cycles after its request, and the sweep's requests carry no
  // tag, so we delay the address to pair it with its data.
  logic                             scan;
  logic                             scan_q;
  logic                             fixed_end;
  logic [ReadLatency-1:0][OnuW-1:0] onu_addr_q;
  logic [      Depth-1:0]           tc_seen;
  logic [      Depth-1:0]           onu_seen;
  logic [      Depth-1:0]           withdraw;

  assign scan = (phase == PhFixed);

  // T-CONT that can open a burst
  //
  // Any other T-CONT is never allocated: it is not polled, has no fixed credit, is never probed,
  // and has no demand for an assured or surplus grant, which in the co build a hint could give it.
  // The maximum is left out of the fixed case because commands keep it at or above the fixed rate.
  logic tc_opener;
  logic tc_hinted;

  assign tc_hinted = HasHints && tc_live.hint_en &&
      ((tc_live.assured_rate != '0) || (tc_live.weight != '0));
  assign tc_opener = tc_live.valid && ((tc_live.src == SrcReport) || (tc_live.fixed_rate != '0) ||
      ((tc_live.max_words != '0) && ((tc_live.src == SrcMonitor) || tc_hinted)));

  // A fixed sweep that ran to its end leaves for the assured sweep, or ends the pass at a deadline
  assign fixed_end = scan_q && (phase == PhAssured || phase == PhDone);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q     <= 1'b0;
      onu_addr_q <= '0;
    end else begin
      scan_q        <= scan;
      onu_addr_q[0] <= onu_addr;
      for (int unsigned stage = 1; stage < ReadLatency; stage++) begin
        onu_addr_q[stage] <= onu_addr_q[stage-1];
      end
    end
  end

  for (genvar index = 0; index < Depth; index++) begin : g_seen
    assign tc_seen[index] = scan && tc_rvalid && tc_opener && (table_q[index].onu == tc_live.onu);
    assign onu_seen[index] = scan && onu_rvalid && onu_live_active &&
        (table_q[index].onu == onu_addr_q[ReadLatency-1]);

    // A request taken in this cycle counts as written after the strobe, as a renewed one does
    assign withdraw[index] = fixed_end && table_q[index].valid && table_q[index].armed &&
        !table_q[index].charged && !table_q[index].renewed && !take_hit[index] &&
        !(table_q[index].has_opener && table_q[index].active);
  end

  // Retire decision at the strobe

  for (genvar index = 0; index < Depth; index++) begin : g_retire
    assign retire[index] = table_q[index].valid && table_q[index].charged &&
        ((last_map == MapNormal) || ((last_map == MapFallback) && table_q[index].charged_fixed));
  end

  // Sweep and packer lookups
  logic [Depth-1:0] sw_hit;
  logic [Depth-1:0] pk_hit;
  logic [Depth-1:0] pk_hit_fixed;

  for (genvar index = 0; index < Depth; index++) begin : g_lookup
    assign sw_hit[index] = table_q[index].valid && table_q[index].armed &&
        !table_q[index].charged && (table_q[index].onu == sw_onu);
    assign pk_hit[index] = table_q[index].valid && table_q[index].charged &&
        (table_q[index].onu == pk_onu);
    assign pk_hit_fixed[index] = pk_hit[index] && table_q[index].charged_fixed;
  end

  assign sw_pending       = (sw_hit != '0);
  assign pk_charged       = (pk_hit != '0);
  assign pk_charged_fixed = (pk_hit_fixed != '0);

  // Table update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
    end else begin
      for (int unsigned index = 0; index < Depth; index++) begin
        if (strobe) begin
          // A charge in the strobe cycle belongs to the abandoned map and is dropped
          if (retire[index]) begin
            table_q[index] <= '0;
          end else begin
            table_q[index].armed         <= table_q[index].valid;
            table_q[index].charged       <= 1'b0;
            table_q[index].charged_fixed <= 1'b0;
            table_q[index].renewed       <= take_hit[index];
            table_q[index].has_opener    <= 1'b0;
            table_q[index].active        <= 1'b0;
          end

          // A request taken with the strobe comes after it, so a retired entry starts again
          if (take_hit[index] && retire[index]) begin
            table_q[index].valid <= 1'b1;
            table_q[index].onu   <= take_onu_q;
          end
        end else if (withdraw[index]) begin
          table_q[index] <= '0;
        end else begin
          if (sw_charge && sw_hit[index]) begin
            table_q[index].charged       <= 1'b1;
            table_q[index].charged_fixed <= sw_fixed;
          end
          if (take_hit[index] && table_q[index].armed) begin
            table_q[index].renewed <= 1'b1;
          end
          if (tc_seen[index]) begin
            table_q[index].has_opener <= 1'b1;
          end
          if (onu_seen[index]) begin
            table_q[index].active <= 1'b1;
          end
        end

        if (take_new[index]) begin
          table_q[index] <= '{
              valid: 1'b1,
              onu: take_onu_q,
              armed: 1'b0,
              charged: 1'b0,
              charged_fixed: 1'b0,
              renewed: 1'b0,
              has_opener: 1'b0,
              active: 1'b0
          };
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [Depth-1:0] same_onu;

  always_comb begin
    same_onu = '0;
    for (int unsigned first = 0; first < Depth; first++) begin
      for (int unsigned second = first + 1; second < Depth; second++) begin
        if (table_q[first].valid && table_q[second].valid &&
            table_q[first].onu == table_q[second].onu) begin
          same_onu[first] = 1'b1;
        end
      end
    end
  end

  olv_cfg_ploam_unique_onu_a :
  assert property (@(posedge clk) disable iff (!rst_n) same_onu == '0);

  olv_cfg_ploam_onu_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) take_q |-> 32'(take_onu_q) < Config.num_onu);

  olv_cfg_ploam_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) take_q && (take_hit == '0) |-> !full);

  olv_cfg_ploam_charge_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n) sw_charge && !strobe |-> sw_pending);

  logic [Depth-1:0] charged_unarmed;

  for (genvar index = 0; index < Depth; index++) begin : g_charged_unarmed
    assign charged_unarmed[index] = table_q[index].charged &&
        !(table_q[index].valid && table_q[index].armed);
  end

  olv_cfg_ploam_charged_armed_a :
  assert property (@(posedge clk) disable iff (!rst_n) charged_unarmed == '0);

  // Every charge of the fixed sweep is a fixed grant or a poll, so its reads showed an opener
  logic [Depth-1:0] charged_unseen;

  for (genvar index = 0; index < Depth; index++) begin : g_charged_unseen
    assign charged_unseen[index] = table_q[index].valid && table_q[index].charged &&
        !(table_q[index].has_opener && table_q[index].active);
  end

  olv_cfg_ploam_charged_seen_a :
  assert property (@(posedge clk) disable iff (!rst_n) fixed_end |-> charged_unseen == '0);

  // A strobe that abandons the fixed sweep leaves its reads out, and they return in the held
  // phase or in the drain. None may reach the flags of the next pass, so every read the table
  // counts was requested after the running fixed sweep began.
  localparam int unsigned ScanAgeW = $clog2(ReadLatency + 1);

  logic [ScanAgeW-1:0] scan_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_age <= '0;
    end else if (!scan || strobe) begin
      scan_age <= '0;
    end else if (scan_age != ScanAgeW'(ReadLatency)) begin
      scan_age <= scan_age + ScanAgeW'(1);
    end
  end

  olv_cfg_ploam_abandon_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan && tc_rvalid && !strobe |-> scan_age == ScanAgeW'(ReadLatency));

  // The strobe and the end of a fixed sweep never share a cycle
  olv_cfg_ploam_end_strobe_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(fixed_end && strobe));
`endif

endmodule
