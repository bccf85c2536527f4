// Houilles-LVP shared definitions

package hlv_pkg;

  // Fixed by the algorithm
  localparam int unsigned NumThreads = 2;
  localparam int unsigned NumWays = 4;
  localparam int unsigned WaysPerHalf = 2;
  localparam int unsigned NumSlots = 4;
  localparam int unsigned SlotBits = $clog2(NumSlots);
  localparam int unsigned HistBits = 10;
  localparam int unsigned TagBits = 10;
  localparam int unsigned GenBits = 4;
  localparam int unsigned DomainBits = 6;
  localparam int unsigned NumDomains = 1 << DomainBits;
  localparam int unsigned CountBits = 2;
  localparam int unsigned CounterBits = 5;
  localparam int unsigned CountersPerRow = 8;
  localparam int unsigned CounterRowBits = HistBits - 3;
  localparam int unsigned CounterRows = 1 << CounterRowBits;
  localparam int unsigned CounterRowWidth = CountersPerRow * CounterBits;
  localparam int unsigned PcBits = 64;
  localparam int unsigned ValueBits = 64;

  // Port counts
  localparam int unsigned NumLookupPorts = 3;
  localparam int unsigned NumWbPorts = 3;
  localparam int unsigned NumCommitPorts = 2;

  // Read copies of the meta and value arrays, one per thread
  localparam int unsigned NumReadCopies = NumThreads;
  // Read copies of every counter array: one per lookup port, one for training
  localparam int unsigned NumCounterCopies = NumLookupPorts + 1;
  localparam int unsigned TrainCounterCopy = NumLookupPorts;

  // Training pipeline lanes: one per thread plus the walk
  localparam int unsigned NumLanes = NumThreads + 1;
  localparam int unsigned WalkLane = NumThreads;

  // Transaction field widths
  localparam int unsigned RobIdBits = 9;
  localparam int unsigned VpqIdxBits = 6;

  // APB
  localparam int unsigned ApbAddrBits = 12;
  localparam int unsigned ApbDataBits = 32;
  localparam int unsigned EventCounterBits = 48;

  // Configuration
  typedef struct packed {
    int unsigned SetBits;
    int unsigned BankBits;
    int unsigned VpqPerThread;
    int unsigned VpqReserved;
    int unsigned TrainQueueDepth;
    int unsigned UrgentLevel;
    int unsigned UrgentWait;
    int unsigned WalkWait;
    int unsigned CapReset;
  } hlv_cfg_t;

  localparam hlv_cfg_t HlvCfgDefault = '{
      SetBits: 8,
      BankBits: 3,
      VpqPerThread: 32,
      VpqReserved: 16,
      TrainQueueDepth: 16,
      UrgentLevel: 12,
      UrgentWait: 8,
      WalkWait: 8,
      CapReset: 2
  };

  // Alternative configurations, used by the formal and layout builds
  /* verilator lint_off UNUSEDPARAM */

  // Small enough for proofs, large enough that every collision still occurs
  localparam hlv_cfg_t HlvCfgFormal = '{
      SetBits: 2,
      BankBits: 1,
      VpqPerThread: 4,
      VpqReserved: 2,
      TrainQueueDepth: 4,
      UrgentLevel: 3,
      UrgentWait: 2,
      WalkWait: 2,
      CapReset: 2
  };

  // Layout configuration, laid out unit by unit
  localparam hlv_cfg_t HlvCfgLayout = '{
      SetBits: 4,
      BankBits: 1,
      VpqPerThread: 4,
      VpqReserved: 2,
      TrainQueueDepth: 4,
      UrgentLevel: 3,
      UrgentWait: 8,
      WalkWait: 8,
      CapReset: 2
  };
  /* verilator lint_on UNUSEDPARAM */

  // Derived sizes
  // Each function reads only its own fields of the configuration
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned hlv_num_banks(hlv_cfg_t cfg);
    return 1 << cfg.BankBits;
  endfunction

  function automatic int unsigned hlv_num_half_banks(hlv_cfg_t cfg);
    return 2 << cfg.BankBits;
  endfunction

  function automatic int unsigned hlv_row_bits(hlv_cfg_t cfg);
    return cfg.SetBits - cfg.BankBits;
  endfunction

  function automatic int unsigned hlv_vpq_entries(hlv_cfg_t cfg);
    return NumThreads * cfg.VpqPerThread;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Response reasons
  typedef enum logic [2:0] {
    ReasonPredicted = 3'd0,
    ReasonOff = 3'd1,
    ReasonInit = 3'd2,
    ReasonSuppressed = 3'd3,
    ReasonNoVpq = 3'd4,
    ReasonBankConflict = 3'd5,
    ReasonTagMiss = 3'd6,
    ReasonLowConf = 3'd7
  } hlv_reason_e;

  localparam int unsigned NumReasons = 8;

  typedef enum logic {
    ProfileFourBit = 1'b0,
    ProfileFiveBit = 1'b1
  } hlv_profile_e;

  typedef enum logic {
    SharingPartitioned = 1'b0,
    SharingShared = 1'b1
  } hlv_sharing_e;

  // Transactions at the ports of hlv_top
  typedef struct packed {
    logic valid;
    logic thread;
    logic [DomainBits-1:0] domain;
    logic [PcBits-1:0] pc;
    logic [RobIdBits-1:0] rob_id;
  } hlv_lookup_req_t;

  typedef struct packed {
    logic valid;
    logic predicted;
    hlv_reason_e reason;
    logic vpq_valid;
    logic [VpqIdxBits-1:0] vpq_idx;
    logic [RobIdBits-1:0] rob_id;
    logic [ValueBits-1:0] value;
  } hlv_lookup_rsp_t;

  typedef struct packed {
    logic valid;
    logic thread;
    logic [VpqIdxBits-1:0] vpq_idx;
    logic [RobIdBits-1:0] rob_id;
    logic consumed;
    logic [ValueBits-1:0] value;
  } hlv_wb_req_t;

  typedef struct packed {
    logic valid;
    logic [RobIdBits-1:0] rob_id;
    logic [VpqIdxBits-1:0] vpq_idx;
  } hlv_mispredict_t;

  typedef struct packed {
    logic valid;
    logic thread;
    logic [VpqIdxBits-1:0] vpq_idx;
    logic [RobIdBits-1:0] rob_id;
  } hlv_commit_req_t;

  typedef struct packed {
    logic valid;
    logic [RobIdBits-1:0] rob_id;
  } hlv_flush_req_t;

  // Storage words
  // Valid and owner of a line are held in flops, the rest in its owner's copy
  typedef struct packed {
    logic [DomainBits-1:0] domain;
    logic [TagBits-1:0] tag;
    logic [GenBits-1:0] gen;
    logic [CountBits-1:0] count_m1;
    logic [NumSlots-1:0][HistBits-1:0] hist;
  } hlv_meta_t;

  typedef logic [NumSlots-1:0][ValueBits-1:0] hlv_values_t;

  // Valid and owner flops of the four ways of one set
  typedef struct packed {
    logic [NumWays-1:0] valid;
    logic [NumWays-1:0] owner;
  } hlv_line_flags_t;

  typedef logic [CounterRowWidth-1:0] hlv_counter_row_t;

  // Mode fields distributed by hlv_ctx
  typedef struct packed {
    logic enable;
    logic last_value;
    hlv_profile_e profile;
    hlv_sharing_e sharing;
    logic [NumThreads-1:0][2:0] cap;
  } hlv_mode_t;

  // Lookup outcome recorded in a VPQ entry at C2
  typedef struct packed {
    logic hit;
    logic [1:0] way;
    logic [GenBits-1:0] gen;
    logic predicted;
    logic [ValueBits-1:0] value;
  } hlv_lookup_result_t;

  // Update handed from a commit to its thread's training queue
  typedef struct packed {
    logic [DomainBits-1:0] domain;
    logic [7:0] set;
    logic [TagBits-1:0] tag;
    logic hit;
    logic [1:0] way;
    logic [GenBits-1:0] gen;
    logic [ValueBits-1:0] value;
  } hlv_train_entry_t;

  // Unit interfaces, sized for the largest configuration
  localparam int unsigned MaxSetBits = 8;
  localparam int unsigned MaxBankBits = 3;
  localparam int unsigned MaxRowBits = MaxSetBits - MaxBankBits;

  // VPQ admission request from a lookup in C0
  typedef struct packed {
    logic valid;
    logic thread;
    logic [RobIdBits-1:0] rob_id;
    logic [DomainBits-1:0] domain;
    logic [MaxSetBits-1:0] set;
    logic [TagBits-1:0] tag;
  } hlv_vpq_alloc_t;

  // Lookup outcome written into the VPQ entry in C2
  typedef struct packed {
    logic valid;
    logic [VpqIdxBits-1:0] idx;
    hlv_lookup_result_t result;
  } hlv_vpq_result_t;

  // VPQ entry fields seen by a writeback
  typedef struct packed {
    logic valid;
    logic thread;
    logic [RobIdBits-1:0] rob_id;
    logic predicted;
    logic [ValueBits-1:0] value;
  } hlv_vpq_view_t;

  // Writeback outcome stored in the VPQ entry
  typedef struct packed {
    logic valid;
    logic [VpqIdxBits-1:0] idx;
    logic correct;
    logic [ValueBits-1:0] value;
  } hlv_vpq_wb_t;

  // Committed update pushed into a training queue
  typedef struct packed {
    logic valid;
    logic thread;
    hlv_train_entry_t entry;
  } hlv_train_push_t;

  // Read request of a training or walk lane in S0
  typedef struct packed {
    logic valid;
    logic urgent;
    logic read;
    logic copy;
    logic [MaxBankBits-1:0] bank;
    logic [1:0] halves;
    logic [MaxRowBits-1:0] row;
    logic [TagBits-1:0] tag;
    logic [DomainBits-1:0] domain;
  } hlv_lane_req_t;

  // Value read of a training lane in S1, on the port granted in S0
  typedef struct packed {
    logic valid;
    logic half;
    logic [MaxRowBits:0] row;
  } hlv_lane_value_read_t;

  // Write of one half-bank in one cycle
  typedef struct packed {
    logic [WaysPerHalf-1:0] meta_en;
    logic [MaxRowBits-1:0] row;
    hlv_meta_t [WaysPerHalf-1:0] meta;
    logic value_en;
    logic value_way;
    hlv_values_t values;
  } hlv_hb_write_t;

  // Line write of one copy, common to all its half-banks
  typedef struct packed {
    logic [MaxRowBits-1:0] row;
    hlv_meta_t meta;
    logic value_way;
    hlv_values_t values;
  } hlv_line_write_t;

  // Write of one counter array row, the same into every copy
  typedef struct packed {
    logic en;
    logic [CounterRowBits-1:0] row;
    hlv_counter_row_t data;
  } hlv_counter_write_t;

  // Hit line handed from hlv_lookup to hlv_conf in C1
  typedef struct packed {
    logic valid;
    logic thread;
    logic last_value;
    hlv_profile_e profile;
    logic [CountBits-1:0] count_m1;
    logic [NumSlots-1:0][HistBits-1:0] hist;
  } hlv_conf_req_t;

  // Victim choice asked of hlv_alloc in S1
  typedef struct packed {
    logic valid;
    logic thread;
    logic [MaxSetBits-1:0] set;
    hlv_sharing_e sharing;
    logic [2:0] cap;
    logic [NumWays-1:0] way_valid;
    logic [NumWays-1:0] way_owner;
  } hlv_victim_req_t;

  typedef struct packed {
    logic refuse;
    logic [1:0] way;
  } hlv_victim_rsp_t;

  // NRU update for a trained line. A new line's touch names no way, because
  // hlv_alloc chose the victim in the same cycle and takes its way from there.
  typedef struct packed {
    logic valid;
    logic victim;
    logic [MaxSetBits-1:0] set;
    logic [1:0] way;
    logic [NumWays-1:0] allowed;
  } hlv_nru_touch_t;

  // Walk operation offered by hlv_ctx
  typedef struct packed {
    logic valid;
    logic [MaxSetBits-1:0] set;
    logic [NumDomains-1:0] domains;
  } hlv_walk_req_t;

  // Line flop change of one lane in its write stage
  typedef struct packed {
    logic allocate;
    logic [NumWays-1:0] clear;
    logic [MaxSetBits-1:0] set;
    logic [1:0] way;
  } hlv_line_change_t;

  // Events counted by hlv_ctx
  typedef struct packed {
    logic valid;
    logic thread;
    hlv_reason_e reason;
  } hlv_lookup_event_t;

  typedef struct packed {
    logic valid;
    logic thread;
    logic trained;
    logic correct;
    logic incorrect;
    logic protocol_error;
  } hlv_commit_event_t;

  typedef struct packed {
    logic valid;
    logic thread;
  } hlv_wb_error_event_t;

  typedef struct packed {
    logic [1:0] queue_full;
    logic stale;
    logic [1:0] suppressed;
    logic allocation;
    logic refusal;
    logic written;
  } hlv_train_event_t;

  // Hashes
  function automatic logic [TagBits-1:0] hlv_tag_fold(logic [PcBits-1:0] pc, int unsigned set_bits);
    logic [7*TagBits-1:0] upper;
    logic [  TagBits-1:0] tag;
    upper = {{(7 * TagBits - PcBits) {1'b0}}, pc >> (set_bits + 1)};
    tag   = '0;
    for (int unsigned chunk = 0; chunk < 7; chunk++) begin
      tag ^= upper[chunk*TagBits+:TagBits];
    end
    return tag;
  endfunction

  // Age of two ROB ids of one thread
  function automatic logic hlv_rob_older(logic [RobIdBits-1:0] a, logic [RobIdBits-1:0] b);
    logic wrap_differs;
    wrap_differs = a[RobIdBits-1] ^ b[RobIdBits-1];
    return wrap_differs ? (a[RobIdBits-2:0] > b[RobIdBits-2:0]) :
                          (a[RobIdBits-2:0] < b[RobIdBits-2:0]);
  endfunction

  // True when id is squashed by a flush at flush_id. An id with the flush's index and the
  // other wrap bit lies 256 behind the flush, so it is older and stays.
  function automatic logic hlv_rob_squashed(logic [RobIdBits-1:0] id,
                                            logic [RobIdBits-1:0] flush_id);
    return id == flush_id || hlv_rob_older(flush_id, id);
  endfunction

endpackage
