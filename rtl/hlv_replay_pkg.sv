// Selective-replay engine shared definitions

package hlv_replay_pkg;

  // Fixed by the core
  localparam int unsigned NumThreads = 2;
  localparam int unsigned RobIdBits = 9;
  localparam int unsigned PregIdBits = 9;
  localparam int unsigned NumSources = 3;

  // Port counts
  localparam int unsigned NumDispatch = 4;
  localparam int unsigned NumIssue = 6;
  localparam int unsigned NumVerdict = 3;
  localparam int unsigned NumSlots = 4;

  // Largest sizes, which set the widths of the unit interfaces
  localparam int unsigned MaxTokens = 16;
  localparam int unsigned MaxTokenBits = 4;
  localparam int unsigned MaxRobIndexBits = RobIdBits - 1;
  localparam int unsigned CreditBits = MaxTokenBits + 1;

  // APB
  localparam int unsigned ApbAddrBits = 12;
  localparam int unsigned ApbDataBits = 32;
  localparam int unsigned EventCounterBits = 48;

  // Configuration
  typedef struct packed {
    int unsigned RobIndexBits;
    int unsigned PregBits;
    int unsigned Tokens;
    int unsigned GroupBits;
  } hlv_replay_cfg_t;

  localparam hlv_replay_cfg_t HlvReplayCfgDefault = '{
      RobIndexBits: 8,
      PregBits: 9,
      Tokens: 16,
      GroupBits: 4
  };

  /* verilator lint_off UNUSEDPARAM */

  // Small enough for proofs, large enough that every collision still occurs
  localparam hlv_replay_cfg_t HlvReplayCfgFormal = '{
      RobIndexBits: 3,
      PregBits: 3,
      Tokens: 2,
      GroupBits: 1
  };

  // Layout configuration, small enough to lay out each unit
  localparam hlv_replay_cfg_t HlvReplayCfgLayout = '{
      RobIndexBits: 5,
      PregBits: 6,
      Tokens: 8,
      GroupBits: 3
  };
  /* verilator lint_on UNUSEDPARAM */

  // Derived sizes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned hlv_replay_entries(hlv_replay_cfg_t cfg);
    return 1 << cfg.RobIndexBits;
  endfunction

  function automatic int unsigned hlv_replay_registers(hlv_replay_cfg_t cfg);
    return 1 << cfg.PregBits;
  endfunction

  function automatic int unsigned hlv_replay_token_bits(hlv_replay_cfg_t cfg);
    return (cfg.Tokens > 1) ? $clog2(cfg.Tokens) : 1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef logic [RobIdBits-1:0] rob_id_t;
  typedef logic [PregIdBits-1:0] preg_id_t;
  typedef logic [MaxTokens-1:0] token_vector_t;
  typedef logic [MaxTokenBits-1:0] token_id_t;

  // Transactions at the ports of hlv_replay_top
  typedef struct packed {
    logic valid;
    logic thread;
    rob_id_t rob_id;
    logic dst_valid;
    preg_id_t dst;
    logic [NumSources-1:0] src_valid;
    preg_id_t [NumSources-1:0] src;
    logic predicted;
  } hlv_replay_dispatch_t;

  typedef struct packed {
    logic valid;
    logic thread;
    rob_id_t rob_id;
    logic dst_valid;
    preg_id_t dst;
    logic [NumSources-1:0] src_valid;
    preg_id_t [NumSources-1:0] src;
  } hlv_replay_issue_t;

  typedef struct packed {
    logic valid;
    logic thread;
    rob_id_t rob_id;
    logic mispredict;
  } hlv_replay_verdict_t;

  typedef struct packed {
    logic valid;
    logic thread;
    rob_id_t rob_id;
  } hlv_replay_request_t;

  // Commit barrier, refetch report and flush of one thread
  typedef struct packed {
    logic valid;
    rob_id_t rob_id;
  } hlv_replay_rob_t;

  // Token grant of one dispatch slot
  typedef struct packed {
    logic valid;
    token_id_t token;
  } hlv_replay_grant_t;

  // Token found by a verdict's ROB id
  typedef struct packed {
    logic hit;
    token_id_t token;
  } hlv_replay_lookup_t;

  // Token freed by a counted verdict in its match cycle
  typedef struct packed {
    logic valid;
    logic thread;
    token_id_t token;
  } hlv_replay_free_t;

  // Acceptance of a request slot, as seen by the window
  typedef struct packed {
    logic valid;
    logic thread;
    rob_id_t rob_id;
  } hlv_replay_accept_t;

  // Destination register of an accepted entry
  typedef struct packed {
    logic valid;
    preg_id_t dst;
  } hlv_replay_reg_t;

  // Mode fields distributed by hlv_replay_ctx
  typedef struct packed {
    logic enable;
    logic refetch_only;
  } hlv_replay_mode_t;

  // Events of one thread in one cycle, counted by hlv_replay_ctx
  typedef struct packed {
    logic [2:0] granted;
    logic [1:0] correct;
    logic [1:0] mispredicted;
    logic [1:0] dropped_pending;
    logic [1:0] dropped_freed;
    logic [2:0] requested;
    logic [2:0] accepted;
    logic refetch;
    logic barrier;
    logic [2:0] no_token;
  } hlv_replay_events_t;

  // Protocol errors of one thread in one cycle
  typedef struct packed {
    logic [2:0] no_credit;
    logic [1:0] verdict;
    logic [2:0] overwrite;
    logic [2:0] issue;
  } hlv_replay_errors_t;

  // Age of two ROB ids of one thread, wrap bit above index_bits
  function automatic logic hlv_replay_older(rob_id_t a, rob_id_t b, int unsigned index_bits);
    logic wrap_differs;
    rob_id_t index_mask;
    index_mask = rob_id_t'((1 << index_bits) - 1);
    wrap_differs = a[index_bits] ^ b[index_bits];
    return wrap_differs ? ((a & index_mask) > (b & index_mask)) :
                          ((a & index_mask) < (b & index_mask));
  endfunction

  // True when id is squashed by a flush at flush_id. An id with the flush's index and the
  // other wrap bit is not squashed: with 256 in flight the core may flush from one past the
  // youngest, and that id then lies 256 behind the flush, at the oldest entry.
  function automatic logic hlv_replay_squashed(rob_id_t id, rob_id_t flush_id,
                                               int unsigned index_bits);
    rob_id_t id_mask;
    id_mask = rob_id_t'((2 << index_bits) - 1);
    return ((id & id_mask) == (flush_id & id_mask)) ||
        hlv_replay_older(flush_id, id, index_bits);
  endfunction

endpackage
