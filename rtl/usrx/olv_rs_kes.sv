// Key-equation solver of the RS(248,216) decoder
//
// We run the reformulated inversionless Berlekamp-Massey array of 3t+1 processing elements and
// unroll it to two iterations per cycle, so the 2t iterations of a codeword take 16 cycles. The
// syndromes enter the array in the cycle that runs the first iteration pair, and the finished
// registers move to the output register in the cycle that starts the next codeword, together with
// the register length taken from the final k. Undecoded codewords skip the iterations and only
// keep their place in the order.

module olv_rs_kes
  import olv_usrx_pkg::*;
  import olv_gf_pkg::*;
#(
    parameter type syn_t = olv_usrx_pkg::usrx_syn_t,
    parameter type key_t = olv_usrx_pkg::usrx_key_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic syn_valid,
    output logic syn_ready,
    input  syn_t syn_in,
    output logic key_valid,
    input  logic key_ready,
    output key_t key_out
);

  localparam int unsigned NumPe = 3 * CorrT + 1;
  localparam int unsigned IterationsPerCycle = 2;
  localparam int unsigned RunCycles = NumSyn / IterationsPerCycle;
  localparam int unsigned RunCountW = $clog2(RunCycles);

  // k stays within -(2t+1) and 2t
  localparam int unsigned StepW = $clog2(NumSyn + 1) + 1;

  typedef logic signed [StepW-1:0] step_t;

  typedef struct packed {
    gf8_t [NumPe-1:0] delta;
    gf8_t [NumPe-1:0] theta;
    gf8_t             gamma;
    step_t            step;
  } array_t;

  typedef enum logic [1:0] {
    ArrayIdle,
    ArrayRun,
    ArrayDone
  } array_state_e;

  // One riBM iteration over all processing elements
  function automatic array_t iterate(input array_t current);
    array_t             next;
    gf8_t   [NumPe-1:0] above;
    logic               swap;

    above = {gf8_t'(0), current.delta[NumPe-1:1]};
    swap  = (current.delta[0] != '0) && !current.step[StepW-1];

    for (int pe = 0; pe < NumPe; pe++) begin
      next.delta[pe] = gf8_mul(current.gamma, above[pe]) ^
          gf8_mul(current.delta[0], current.theta[pe]);
      next.theta[pe] = swap ? above[pe] : current.theta[pe];
    end
    next.gamma = swap ? current.delta[0] : current.gamma;
    next.step  = swap ? ~current.step : current.step + step_t'(1);
    return next;
  endfunction

  array_state_e                 state_q;
  array_state_e                 state_d;
  logic         [RunCountW-1:0] run_count_q;
  logic         [RunCountW-1:0] run_count_d;
  array_t                       array_q;
  array_t                       initial_array;
  array_t                       array_in;
  array_t                       first_pass;
  array_t                       second_pass;
  logic         [   CwLenW-1:0] words_q;
  logic                         undecoded_q;
  key_t                         result;
  logic                         out_free;
  logic                         start;
  logic                         finish;

  // Handshakes
  assign out_free  = !key_valid || key_ready;
  assign syn_ready = (state_q == ArrayIdle) || ((state_q == ArrayDone) && out_free);
  assign start     = syn_valid && syn_ready;
  assign finish    = (state_q == ArrayDone) && out_free;

  // Array start values
  always_comb begin
    initial_array = '0;
    for (int j = 0; j < NumSyn; j++) begin
      initial_array.delta[j] = syn_in.syndrome[j];
    end
    initial_array.delta[NumPe-1] = gf8_t'(1);
    initial_array.theta = initial_array.delta;
    initial_array.gamma = gf8_t'(1);
    initial_array.step = '0;
  end

  // Two iterations
  //
  // Select the syndromes in every cycle the array is not running, not only on start. That keeps
  // key_ready and syn_valid off the select of the 800-bit mux; the array only loads on start.
  assign array_in    = (state_q != ArrayRun) ? initial_array : array_q;
  assign first_pass  = iterate(array_in);
  assign second_pass = iterate(first_pass);

  // Sequencing
  always_comb begin
    state_d     = state_q;
    run_count_d = run_count_q;
    case (state_q)
      ArrayRun: begin
        run_count_d = run_count_q + RunCountW'(1);
        if (run_count_q == RunCountW'(RunCycles - 1)) begin
          state_d = ArrayDone;
        end
      end
      ArrayDone: begin
        if (out_free) begin
          state_d = ArrayIdle;
        end
      end
      // Idle. A plain case with a default, because a unique case reports the unknown state
      // ahead of the first reset edge; olv_kes_state_a checks that the state is legal.
      default: ;
    endcase

    if (start) begin
      state_d     = syn_in.undecoded ? ArrayDone : ArrayRun;
      run_count_d = RunCountW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= ArrayIdle;
      run_count_q <= '0;
    end else begin
      state_q     <= state_d;
      run_count_q <= run_count_d;
    end
  end

  // Array registers
  always_ff @(posedge clk) begin
    if (start || (state_q == ArrayRun)) begin
      array_q <= second_pass;
    end
    if (start) begin
      words_q     <= syn_in.words;
      undecoded_q <= syn_in.undecoded;
    end
  end

  // Output register
  always_comb begin
    result = '0;
    for (int i = 0; i < LambdaTerms; i++) begin
      result.lambda[i] = array_q.delta[CorrT+i];
    end
    for (int i = 0; i < OmegaTerms; i++) begin
      result.omega[i] = array_q.delta[i];
    end

    // We take L = (2t - k)/2 as t - k/2, since k is even after 2t iterations and 2t - k can reach
    // 64, one past the signed range of k.
    result.length    = CwLenW'(CorrT) - CwLenW'(array_q.step >>> 1);
    result.words     = words_q;
    result.undecoded = undecoded_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid <= 1'b0;
    end else if (finish) begin
      key_valid <= 1'b1;
    end else if (key_ready) begin
      key_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      key_out <= result;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned IterationCountW = $clog2(NumSyn + 1);

  logic [        RunCountW:0] blocked_cycles;
  logic [IterationCountW-1:0] iterations;
  logic [                1:0] pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_cycles <= '0;
      iterations     <= '0;
      pending        <= '0;
    end else begin
      if (syn_ready || key_valid) begin
        blocked_cycles <= '0;
      end else begin
        blocked_cycles <= blocked_cycles + 1'b1;
      end

      if (start) begin
        iterations <= IterationCountW'(IterationsPerCycle);
      end else if (state_q == ArrayRun) begin
        iterations <= iterations + IterationCountW'(IterationsPerCycle);
      end

      pending <= pending + 2'(start) - 2'(key_valid && key_ready);
    end
  end

  olv_kes_key_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    key_valid && !key_ready |=> key_valid && $stable(
      key_out
  ));

  olv_kes_syn_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    syn_valid && !syn_ready |=> syn_valid && $stable(
      syn_in
  ));

  olv_kes_syn_wait_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    blocked_cycles < (RunCountW + 1)'(RunCycles));

  olv_kes_iterations_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    finish && !undecoded_q |-> iterations == IterationCountW'(NumSyn));

  olv_kes_even_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) finish && !undecoded_q |-> !array_q.step[0]);

  olv_kes_state_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q inside {ArrayIdle, ArrayRun, ArrayDone});

  olv_kes_no_loss_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending == 2'(state_q != ArrayIdle) + 2'(key_valid));
`endif

endmodule
