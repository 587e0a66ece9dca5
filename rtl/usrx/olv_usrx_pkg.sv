// Types, widths and the configuration struct of the upstream burst receiver

package olv_usrx_pkg;

  // Field widths
  localparam int unsigned WordW = 32;
  localparam int unsigned AllocW = 14;
  localparam int unsigned OnuIdW = 10;
  localparam int unsigned GrantW = 16;
  localparam int unsigned FrameW = 16;
  localparam int unsigned TimeW = 16;
  localparam int unsigned BufOccW = 24;
  localparam int unsigned CrcW = 8;
  localparam int unsigned IndW = 9;
  localparam int unsigned PliW = 14;
  localparam int unsigned KeyW = 2;
  localparam int unsigned PortW = 16;
  localparam int unsigned OptionsW = 18;
  localparam int unsigned HecW = 13;
  localparam int unsigned RxWordsW = 16;
  localparam int unsigned BipW = 6;
  localparam int unsigned CountW = 16;
  localparam int unsigned RetireW = 8;
  localparam int unsigned ByteCountW = 3;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // RS(248,216) over GF(2^8)
  localparam int unsigned SymW = 8;
  localparam int unsigned SymbolsPerWord = 4;
  localparam int unsigned CwDataWords = 54;
  localparam int unsigned CwParityWords = 8;
  localparam int unsigned CwWords = CwDataWords + CwParityWords;
  localparam int unsigned CwLenW = 6;
  localparam int unsigned WordIdxW = 6;
  localparam int unsigned CorrT = 16;
  localparam int unsigned NumSyn = 2 * CorrT;
  localparam int unsigned LambdaTerms = CorrT + 1;
  localparam int unsigned OmegaTerms = CorrT;
  localparam int unsigned SymCountW = 5;

  // FS burst and XGEM framing
  localparam int unsigned FsHeaderW = 32;
  localparam int unsigned XgemHeaderW = 64;
  localparam int unsigned XgemHeaderWords = 2;
  localparam int unsigned PloamWords = 12;
  localparam int unsigned HecLatency = 3;
  localparam logic [PortW-1:0] IdlePortDefault = 16'hffff;

  // Every size of the block
  typedef struct packed {
    int unsigned num_onu;
    int unsigned desc_depth;
    int unsigned burst_depth;
    int unsigned token_depth;
    int unsigned ploam_depth;
    int unsigned buf_depth;
    int unsigned ring_depth;
    int unsigned counter_w;
  } usrx_config_t;

  localparam usrx_config_t UsrxDefaultConfig = '{
      num_onu: 256,
      desc_depth: 32,
      burst_depth: 8,
      token_depth: 32,
      ploam_depth: 4,
      buf_depth: 512,
      ring_depth: 8,
      counter_w: 32
  };

  // Codeword records of the delay buffer. Only a matched burst leaves records, and it holds a
  // descriptor until the parser has taken its last allocation, so at most desc_depth + 1 bursts
  // have records in the buffer. Each of them has at most one record shorter than a full codeword,
  // and all but the oldest full record still have their 54 words in the buffer.
  function automatic int unsigned usrx_record_depth(input int unsigned desc_depth,
                                                    input int unsigned buf_depth);
    return desc_depth + 1 + buf_depth / CwDataWords + 1;
  endfunction

  // Burst descriptor from the upstream scheduler, one per allocation
  typedef struct packed {
    logic [AllocW-1:0] alloc_id;
    logic [OnuIdW-1:0] onu_id;
    logic [GrantW-1:0] grant;
    logic              dbru;
    logic              ploam;
    logic              fec;
    logic [FrameW-1:0] frame;
    logic [TimeW-1:0]  start_time;
    logic              last;
  } usrx_desc_t;

  // PHY adaptation: one word a cycle, and the burst start and lost events
  typedef struct packed {
    logic              valid;
    logic [WordW-1:0]  data;
    logic              start;
    logic              lost;
    logic [FrameW-1:0] frame;
    logic [TimeW-1:0]  start_time;
  } usrx_phy_t;

  // Segmented burst word to the syndrome unit and the delay buffer. A beat without data closes a
  // burst cut short, and the codeword left open with it.
  typedef struct packed {
    logic [WordW-1:0] data;
    logic             has_data;
    logic             cw_first;
    logic             cw_last;
    logic             parity;
    logic             fec;
    logic             burst_first;
    logic             burst_last;
    logic             cut;
  } usrx_word_t;

  typedef enum logic [1:0] {
    TokenReceived    = 2'd0,
    TokenLost        = 2'd1,
    TokenUndescribed = 2'd2
  } usrx_token_kind_e;

  // One per PHY event, in event order. The parser first retires `retire` descriptors with empty
  // records, then handles the event's own burst.
  typedef struct packed {
    usrx_token_kind_e   kind;
    logic [RetireW-1:0] retire;
    logic [FrameW-1:0]  frame;
    logic [TimeW-1:0]   start_time;
  } usrx_token_t;

  // Syndromes of one codeword; syndrome[j] is the received polynomial at alpha^j
  typedef struct packed {
    logic [NumSyn-1:0][SymW-1:0] syndrome;
    logic [CwLenW-1:0]           words;
    logic                        undecoded;
  } usrx_syn_t;

  // Solver result: the error locator and the evaluator of the reformulated inversionless
  // Berlekamp-Massey array, both as coefficient vectors from degree 0, and the length of the
  // recursion's register. A locator whose degree differs from that length has no codeword within
  // reach.
  typedef struct packed {
    logic [LambdaTerms-1:0][SymW-1:0] lambda;
    logic [OmegaTerms-1:0][SymW-1:0]  omega;
    logic [CwLenW-1:0]                length;
    logic [CwLenW-1:0]                words;
    logic                             undecoded;
  } usrx_key_t;

  // Oldest searched codeword and the top entry of its error stack
  typedef struct packed {
    logic                 done;
    logic                 failed;
    logic                 undecoded;
    logic [SymCountW-1:0] symbols;
    logic                 top_valid;
    logic [WordIdxW-1:0]  top_word;
    logic [WordW-1:0]     top_pattern;
  } usrx_head_t;

  typedef struct packed {
    logic pop;
    logic free;
  } usrx_head_req_t;

  // Corrected data word in line order, parity removed
  typedef struct packed {
    logic [WordW-1:0]     data;
    logic                 has_data;
    logic                 err;
    logic                 cw_end;
    logic                 cw_fec;
    logic                 cw_failed;
    logic                 cw_undecoded;
    logic [SymCountW-1:0] cw_symbols;
    logic                 burst_first;
    logic                 burst_last;
    logic                 cut;
  } usrx_data_t;

  // Allocation-status record; the fields and their order are those of the allocator's status
  // input
  typedef struct packed {
    logic [AllocW-1:0]   alloc_id;
    logic [FrameW-1:0]   frame;
    logic                dbru;
    logic [BufOccW-1:0]  bufocc;
    logic                crc_fail;
    logic [RxWordsW-1:0] words;
  } usrx_status_t;

  typedef enum logic [2:0] {
    OutcomeOk          = 3'd0,
    OutcomeHeaderFail  = 3'd1,
    OutcomeOnuMismatch = 3'd2,
    OutcomeTruncated   = 3'd3,
    OutcomeLost        = 3'd4,
    OutcomeMissed      = 3'd5
  } usrx_outcome_e;

  typedef struct packed {
    logic [OnuIdW-1:0] onu_id;
    logic [FrameW-1:0] frame;
    logic [TimeW-1:0]  start_time;
    logic [IndW-1:0]   ind;
    usrx_outcome_e     outcome;
    logic [BipW-1:0]   bip_errors;
    logic [CountW-1:0] cw_count;
    logic [CountW-1:0] cw_corrected;
    logic [CountW-1:0] cw_failed;
    logic [CountW-1:0] symbols;
    logic [CountW-1:0] hec_failures;
  } usrx_report_t;

  // Parser to delineation: payload words, allocation ends with their record, burst ends with
  // their report. The delineation fills in the received words and the HEC failures. An
  // allocation's first payload beat carries its payload length, so that a frame that overruns it
  // is known at its header.
  typedef struct packed {
    logic [WordW-1:0]  data;
    logic              payload;
    logic              err;
    logic              alloc_first;
    logic [GrantW-1:0] alloc_words;
    logic              alloc_last;
    logic              burst_last;
    logic [AllocW-1:0] alloc_id;
    logic [OnuIdW-1:0] onu_id;
    usrx_status_t      record;
    usrx_report_t      report;
  } usrx_beat_t;

  typedef struct packed {
    logic [WordW-1:0]  data;
    logic              first;
    logic              last;
    logic [OnuIdW-1:0] onu_id;
    logic              err;
  } usrx_ploam_t;

  typedef struct packed {
    logic [WordW-1:0]      data;
    logic                  sof;
    logic                  eof;
    logic [ByteCountW-1:0] bytes;
    logic                  err;
    logic [PliW-1:0]       pli;
    logic [KeyW-1:0]       key_index;
    logic [PortW-1:0]      port_id;
    logic [OptionsW-1:0]   options;
    logic                  lf;
    logic [AllocW-1:0]     alloc_id;
    logic [OnuIdW-1:0]     onu_id;
  } usrx_frame_t;

  // Counter increments of each unit, one cycle each
  typedef struct packed {
    logic undescribed;
    logic excess;
    logic long_burst;
  } usrx_burst_events_t;

  typedef struct packed {
    logic ploam_received;
    logic ploam_dropped;
  } usrx_fs_events_t;

  typedef struct packed {
    logic hec_corrected;
    logic hec_failed;
    logic delineation_loss;
  } usrx_xgem_events_t;

  // Frame numbers compare modulo 2^16 over half their range, then StartTime
  function automatic logic key_older(
      input logic [FrameW-1:0] frame_a, input logic [TimeW-1:0] time_a,
      input logic [FrameW-1:0] frame_b, input logic [TimeW-1:0] time_b);
    logic [FrameW-1:0] distance;
    distance = frame_b - frame_a;
    if (distance == '0) begin
      return time_a < time_b;
    end
    return !distance[FrameW-1];
  endfunction

endpackage
