// Konya-LBIST streaming-scan network shared definitions

package kl_ssn_pkg;

  // Ring and slot geometry
  localparam int unsigned MaxNodes = 8;
  localparam int unsigned NodeIdxWidth = 3;
  localparam int unsigned WordWidth = 16;
  localparam int unsigned SlotWords = 6;
  localparam int unsigned WordIdxWidth = 3;
  localparam int unsigned DataWords = 4;
  localparam int unsigned DataWidth = 64;
  localparam int unsigned KindWidth = 4;
  localparam int unsigned AddrWidth = 4;

  // Reference configuration: nodes 0 to 3 in group 0, nodes 4 to 7 in group 1
  localparam int unsigned RefNumNodes = 8;
  localparam int unsigned MaxGroups = 7;
  localparam int unsigned GroupWidth = 3;
  localparam logic [MaxNodes-1:0][GroupWidth-1:0] RefNodeGroups = '{
      7: 3'd1,
      6: 3'd1,
      5: 3'd1,
      4: 3'd1,
      default: 3'd0
  };

  // Slot kinds
  typedef enum logic [KindWidth-1:0] {
    KindEmpty     = 4'h0,
    KindSeed      = 4'h1,
    KindWrite     = 4'h2,
    KindRead      = 4'h3,
    KindCollect   = 4'h4,
    KindConfig    = 4'h5,
    KindFlush     = 4'h6,
    KindResult    = 4'h8,
    KindSignature = 4'h9,
    KindError     = 4'hA
  } kl_ssn_kind_e;

  // Addresses: a node, a group (AddrGroupBase + group) or the host
  localparam logic [AddrWidth-1:0] AddrGroupBase = 4'h8;
  localparam logic [AddrWidth-1:0] AddrHost = 4'hF;

  // Header, the first word of a slot
  typedef struct packed {
    logic [MaxNodes-1:0]  credit;
    kl_ssn_kind_e         kind;
    logic [AddrWidth-1:0] addr;
  } kl_ssn_header_t;

  // One ring word with its first-of-slot bit
  typedef struct packed {
    logic                 first;
    logic [WordWidth-1:0] data;
  } kl_ssn_word_t;

  // A whole slot as the host and the nodes hold it
  typedef struct packed {
    kl_ssn_header_t       header;
    logic [WordWidth-1:0] tag;
    logic [DataWidth-1:0] data;
  } kl_ssn_slot_t;

  // Result codes of RESULT and SIGNATURE
  typedef enum logic [1:0] {
    CodeOk      = 2'd0,
    CodeSlverr  = 2'd1,
    CodeDropped = 2'd2,
    CodeTimeout = 2'd3
  } kl_ssn_code_e;

  // Request that a RESULT answers
  typedef enum logic [1:0] {
    AnswerWrite  = 2'd0,
    AnswerRead   = 2'd1,
    AnswerConfig = 2'd2,
    AnswerFlush  = 2'd3
  } kl_ssn_answer_e;

  // ERROR codes
  typedef enum logic [3:0] {
    ErrNone        = 4'd0,
    ErrUnknownKind = 4'd1,
    ErrBadAddress  = 4'd2,
    ErrHostTimeout = 4'd3,
    ErrStray       = 4'd4,
    ErrSeedLost    = 4'd5,
    ErrSeedTimeout = 4'd6,
    ErrSeedFlushed = 4'd7
  } kl_ssn_error_e;

  // Tag words
  localparam int unsigned RegAddrWidth = 12;
  localparam int unsigned IntervalWidth = 6;

  typedef struct packed {
    kl_ssn_answer_e          answer;
    kl_ssn_code_e            code;
    logic [RegAddrWidth-1:0] addr;
  } kl_ssn_result_tag_t;

  typedef struct packed {
    logic [1:0]               reserved_hi;
    kl_ssn_code_e             code;
    logic [5:0]               reserved_lo;
    logic [IntervalWidth-1:0] interval;
  } kl_ssn_signature_tag_t;

  typedef struct packed {
    kl_ssn_error_e        code;
    logic [3:0]           reserved;
    kl_ssn_kind_e         kind;
    logic [AddrWidth-1:0] addr;
  } kl_ssn_error_tag_t;

  typedef struct packed {
    logic [3:0]               reserved;
    logic [IntervalWidth-1:0] last_offset;  // count - 1
    logic [IntervalWidth-1:0] first;
  } kl_ssn_collect_tag_t;

  // Node settings written by CONFIG (tag selects, data[15:0] holds the value)
  localparam int unsigned SettingWidth = 16;
  localparam logic [WordWidth-1:0] SettingWaitLimit = 16'h0000;
  localparam logic [WordWidth-1:0] SettingGap = 16'h0001;
  localparam int unsigned WaitLimitWidth = 16;
  localparam logic [WaitLimitWidth-1:0] WaitLimitReset = 16'd4096;
  localparam int unsigned GapWidth = 8;
  localparam logic [GapWidth-1:0] GapReset = 8'd8;

  // Seed credits and owed responses
  localparam int unsigned SeedCredits = 2;
  localparam int unsigned CreditWidth = 2;
  localparam int unsigned OwedWidth = 7;

  // Slot schedule: in each frame of 16 slots, slots 3, 7 and 11 are reserved
  // EMPTY slots while any node owes responses, and slot 15 is a free EMPTY
  localparam int unsigned FrameSlots = 16;
  localparam int unsigned FrameIdxWidth = 4;

  // Host registers, byte addresses in the tag of a WRITE or READ to AddrHost
  localparam int unsigned HostDataWidth = 32;
  localparam logic [RegAddrWidth-1:0] HostRegId = 12'h000;
  localparam logic [RegAddrWidth-1:0] HostRegFlags = 12'h004;
  localparam logic [RegAddrWidth-1:0] HostRegFramingCount = 12'h008;
  localparam logic [RegAddrWidth-1:0] HostRegWaitLimit = 12'h00C;
  localparam logic [RegAddrWidth-1:0] HostRegCredits = 12'h010;
  localparam logic [RegAddrWidth-1:0] HostRegOwing = 12'h014;
  localparam logic [RegAddrWidth-1:0] HostRegNodes = 12'h018;
  localparam logic [HostDataWidth-1:0] HostId = 32'h4B53_0102;
  localparam int unsigned HostWaitWidth = 20;
  localparam logic [HostWaitWidth-1:0] HostWaitReset = 20'h1_0000;
  localparam int unsigned FramingCountWidth = 16;

  // Sticky host flags, FLAGS bits
  localparam int unsigned NumFlags = 5;
  localparam int unsigned FlagFraming = 0;
  localparam int unsigned FlagUnknownKind = 1;
  localparam int unsigned FlagBadAddress = 2;
  localparam int unsigned FlagHostTimeout = 3;
  localparam int unsigned FlagStray = 4;

  // LBIST test data registers, as the TDR engine sees them
  localparam int unsigned TdrWidth = 64;
  localparam int unsigned TdrIdxWidth = 7;
  localparam int unsigned CmdCountWidth = 16;
  localparam int unsigned SeedCountWidth = 21;
  localparam int unsigned FifoLevelWidth = 7;
  localparam int unsigned FifoDepth = 64;

  // Access TDR command, shifted in
  typedef struct packed {
    logic [17:0]             reserved;
    logic                    valid;
    logic                    write;
    logic [RegAddrWidth-1:0] addr;
    logic [31:0]             wdata;
  } kl_ssn_access_cmd_t;

  // Access TDR status, captured
  typedef struct packed {
    logic [11:0]              reserved;
    logic [CmdCountWidth-1:0] cmd_count;
    logic                     overrun;
    logic [1:0]               result;
    logic                     pending;
    logic [31:0]              rdata;
  } kl_ssn_access_status_t;

  // Seed TDR status, captured
  typedef struct packed {
    logic [10:0]               reserved_hi;
    logic [SeedCountWidth-1:0] seed_count;
    logic [21:0]               reserved_lo;
    logic [FifoLevelWidth-1:0] level;
    logic                      overrun;
    logic                      dropped;
    logic                      pending;
  } kl_ssn_seed_status_t;

  // RESULT values of the access capture
  localparam logic [1:0] TdrResultNone = 2'd0;
  localparam logic [1:0] TdrResultDone = 2'd1;
  localparam logic [1:0] TdrResultError = 2'd2;
  localparam logic [1:0] TdrResultDropped = 2'd3;

  // LBIST registers the engine addresses itself
  localparam logic [RegAddrWidth-1:0] LbistRegCtrl = 12'h004;
  localparam logic [RegAddrWidth-1:0] LbistGoldenBase = 12'h200;

  // Work the node hands to its TDR engine
  typedef enum logic [1:0] {
    JobSeed    = 2'd0,
    JobWrite   = 2'd1,
    JobRead    = 2'd2,
    JobCollect = 2'd3
  } kl_ssn_job_e;

  typedef struct packed {
    kl_ssn_job_e          kind;
    logic [WordWidth-1:0] tag;   // sequence number, register address or COLLECT range
    logic [DataWidth-1:0] data;  // seed or write data
  } kl_ssn_job_t;

  // Response the node puts into a slot (it adds the header address and credit)
  typedef struct packed {
    kl_ssn_kind_e         kind;
    logic [WordWidth-1:0] tag;
    logic [DataWidth-1:0] data;
  } kl_ssn_rsp_t;

  // TDR port of one LBIST instance, as driven into it
  typedef struct packed {
    logic tdi;
    logic capture_dr;
    logic shift_dr;
    logic update_dr;
    logic sel_access;
    logic sel_seed;
  } kl_ssn_tdr_port_t;

  // Classify a kind
  function automatic logic kl_ssn_is_request(kl_ssn_kind_e kind);
    return kind inside {KindSeed, KindWrite, KindRead, KindCollect, KindConfig, KindFlush};
  endfunction

  function automatic logic kl_ssn_is_response(kl_ssn_kind_e kind);
    return kind inside {KindResult, KindSignature, KindError};
  endfunction

endpackage
