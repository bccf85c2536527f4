// Houilles-LVP testbench package

package hlv_tb_pkg;
  import hlv_pkg::*;

  // Register map from the software header
  import "DPI-C" function int hlv_regs_num_keys();
  import "DPI-C" function int hlv_regs_value(input int key);
  import "DPI-C" function int hlv_regs_counter_offset(
    input int thread,
    input int index,
    input int high
  );

  typedef enum int {
    KeyRegId,
    KeyRegCtrl,
    KeyRegCaps,
    KeyRegInval,
    KeyRegStatus,
    KeyRegClear,
    KeyRegWalkMaskLo,
    KeyRegWalkMaskHi,
    KeyRegPendMaskLo,
    KeyRegPendMaskHi,
    KeyRegOcc0,
    KeyRegOcc1,
    KeyIdValue,
    KeyCtrlReset,
    KeyCapsReset,
    KeyStatusReset,
    KeyCtrlEnable,
    KeyCtrlLastValue,
    KeyCtrlProfile,
    KeyCtrlSharing,
    KeyCapsCap0Shift,
    KeyCapsCap1Shift,
    KeyCapsCapMask,
    KeyInvalDomainMask,
    KeyClearAll,
    KeyStatusInitBusy,
    KeyStatusWalkBusy,
    KeyStatusWalkPending,
    KeyStatusSharingEffective,
    KeyStatusSharingPending,
    KeyOccMask,
    KeyCntNum,
    KeyCntLookups,
    KeyCntPredictions,
    KeyCntCorrect,
    KeyCntIncorrect,
    KeyCntCommitted,
    KeyCntRsnOff,
    KeyCntRsnInit,
    KeyCntRsnSuppressed,
    KeyCntRsnNoVpq,
    KeyCntRsnBankConflict,
    KeyCntRsnTagMiss,
    KeyCntRsnLowConf,
    KeyCntDropQueueFull,
    KeyCntDropStale,
    KeyCntDropSuppressed,
    KeyCntDropProtocol,
    KeyCntAllocations,
    KeyCntRefusals,
    KeyCntTrained,
    NumKeys
  } hlv_reg_key_e;

  // Event counter numbers of the specification, used to index the model
  localparam int CntLookups = 0;
  localparam int CntPredictions = 1;
  localparam int CntCorrect = 2;
  localparam int CntIncorrect = 3;
  localparam int CntCommitted = 4;
  localparam int CntRsnBase = 4;
  localparam int CntDropQueueFull = 12;
  localparam int CntDropStale = 13;
  localparam int CntDropSuppressed = 14;
  localparam int CntDropProtocol = 15;
  localparam int CntAllocations = 16;
  localparam int CntRefusals = 17;
  localparam int CntTrained = 18;
  localparam int NumCounters = 19;

  localparam int NumSets = 256;
  localparam int VpqEntries = 64;
  localparam int VpqPerThreadTb = 32;
  localparam int QueueDepth = 16;
  localparam int InitCycles = 128;
  localparam int WriteMin = 4;
  localparam int WriteMax = 183;

  function automatic int reg_key(hlv_reg_key_e key);
    return hlv_regs_value(int'(key));
  endfunction

  function automatic int counter_key_index(int index);
    return hlv_regs_value(int'(KeyCntLookups) + index);
  endfunction

  // Signals of one cycle at the ports of hlv_top
  typedef struct packed {
    logic rst_n;
    hlv_lookup_req_t [NumLookupPorts-1:0] lookup;
    hlv_wb_req_t [NumWbPorts-1:0] wb;
    hlv_commit_req_t [NumCommitPorts-1:0] commit;
    hlv_flush_req_t [NumThreads-1:0] flush;
    logic psel;
    logic penable;
    logic pwrite;
    logic [ApbAddrBits-1:0] paddr;
    logic [ApbDataBits-1:0] pwdata;
    logic [ApbDataBits/8-1:0] pstrb;
    logic [2:0] pprot;
  } tb_inputs_t;

  typedef struct packed {
    logic ready;
    hlv_lookup_rsp_t [NumLookupPorts-1:0] rsp;
    hlv_mispredict_t [NumThreads-1:0] mispredict;
    logic pready;
    logic [ApbDataBits-1:0] prdata;
    logic pslverr;
  } tb_outputs_t;

  // Random numbers, independent of the simulator's generator
  class hlv_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E3779B97F4A7C15 + 64'h632BE59BD9B4E019;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next64();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545F4914F6CDD1D;
    endfunction

    function int below(int n);
      if (n <= 0) return 0;
      return int'(next64() % longint'(n));
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction

    function int range(int low, int high);
      return low + below(high - low + 1);
    endfunction
  endclass

  // Error counting and reporting
  class hlv_scoreboard;
    longint cycle;
    int errors;
    int isolation_errors;
    longint checks;
    int max_printed = 40;
    string first_error;

    function void error(string text);
      errors++;
      if (first_error == "") first_error = text;
      if (errors <= max_printed) $display("ERROR cycle %0d: %s", cycle, text);
      else if (errors == max_printed + 1) $display("ERROR further errors not printed");
    endfunction

    function void check(bit condition, string text);
      checks++;
      if (!condition) error(text);
    endfunction

    function void note(string text);
      $display("NOTE cycle %0d: %s", cycle, text);
    endfunction
  endclass

  // Words of one line in its owner's copy of the arrays
  typedef struct packed {
    bit [DomainBits-1:0] domain;
    bit [TagBits-1:0] tag;
    bit [GenBits-1:0] gen;
    bit [2:0] count;
    bit [NumSlots-1:0][HistBits-1:0] hist;
    bit [NumSlots-1:0][ValueBits-1:0] value;
  } tb_line_t;

  // Training update, from its commit to its issue
  typedef struct {
    int seq;
    longint commit_cycle;
    bit thread;
    bit [DomainBits-1:0] domain;
    bit [7:0] set;
    bit [TagBits-1:0] tag;
    bit hit;
    bit [1:0] way;
    bit [GenBits-1:0] gen;
    bit [ValueBits-1:0] value;
    longint issue_cycle;
    bit sharing;
    bit last_value;
    bit profile;
    bit [2:0] cap;
    bit [15:0] needs;
    bit [15:0] read_ports;
    bit urgent;
    bit shared_read;
    bit followed;
  } tb_update_t;

  // Walk operation of one set
  typedef struct {
    longint issue_cycle;
    int set;
    bit [NumDomains-1:0] mask;
    bit urgent;
  } tb_walk_op_t;

  // Victim that the other thread may not choose
  typedef struct {
    longint issue_cycle;
    bit thread;
    int set;
    int way;
  } tb_hold_t;

  // Change that lands in the table as lookups see it
  typedef enum int {
    ChangeWord,
    ChangeFlops,
    ChangeCounter
  } tb_change_kind_e;

  typedef struct {
    longint cycle;
    tb_change_kind_e kind;
    bit thread;
    int set;
    int way;
    tb_line_t word;
    bit valid;
    bit owner;
    int slot;
    int index;
    bit [CounterBits-1:0] value;
  } tb_change_t;

  // Counter writes of one update
  typedef struct packed {
    bit [NumSlots-1:0] touched;
    bit [NumSlots-1:0][HistBits-1:0] index;
    bit [NumSlots-1:0][CounterBits-1:0] value;
  } tb_counter_writes_t;

  // Event counted in a given cycle
  typedef struct {
    longint cycle;
    bit thread;
    int index;
  } tb_event_t;

  // Another value that two writebacks of one load in one cycle may have stored
  typedef struct {
    int index;
    bit [ValueBits-1:0] value;
  } tb_fork_t;

  // VPQ entry as the model sees it
  typedef struct {
    bit held;
    bit thread;
    bit [RobIdBits-1:0] rob_id;
    longint lookup_cycle;
    longint rsp_cycle;
    longint free_from;
    bit predicted;
    bit [ValueBits-1:0] pred_value;
    bit hit;
    bit [1:0] way;
    bit [GenBits-1:0] gen;
    bit [DomainBits-1:0] domain;
    bit [7:0] set;
    bit [TagBits-1:0] tag;
    bit wb_done;
    longint wb_cycle;
    bit [ValueBits-1:0] wb_value;
  } tb_vpq_entry_t;

  // Lookup waiting for its response, with the expected outcome
  typedef struct {
    longint cycle;
    int port;
    hlv_lookup_req_t req;
    bit [7:0] set;
    bit [TagBits-1:0] tag;
    bit last_value;
    bit profile;
    bit sharing;
    bit killed;
    bit admitted;
    bit lost;
    int taker;
    hlv_reason_e reason;
    bit [ValueBits-1:0] value;
    bit hit;
    bit [1:0] way;
    bit [GenBits-1:0] gen;
  } tb_lookup_t;

  function automatic bit [2:0] pc_bank(bit [63:0] pc);
    return pc[3:1];
  endfunction

  function automatic bit [7:0] pc_set(bit [63:0] pc);
    return pc[8:1];
  endfunction

  function automatic bit [TagBits-1:0] pc_tag(bit [63:0] pc);
    return pc[18:9] ^ pc[28:19] ^ pc[38:29] ^ pc[48:39] ^ pc[58:49] ^ {5'b0, pc[63:59]};
  endfunction

  function automatic bit rob_older(bit [RobIdBits-1:0] a, bit [RobIdBits-1:0] b);
    if (a[RobIdBits-1] == b[RobIdBits-1]) return a[RobIdBits-2:0] < b[RobIdBits-2:0];
    return a[RobIdBits-2:0] > b[RobIdBits-2:0];
  endfunction

  function automatic bit rob_squashed(bit [RobIdBits-1:0] id, bit [RobIdBits-1:0] flush_id);
    return id == flush_id || rob_older(flush_id, id);
  endfunction

  function automatic string reason_name(int reason);
    case (reason)
      0: return "predicted";
      1: return "off";
      2: return "initializing";
      3: return "suppressed";
      4: return "no VPQ entry";
      5: return "bank conflict";
      6: return "tag miss";
      7: return "low confidence";
      default: return "?";
    endcase
  endfunction

  `include "hlv_model.svh"
  `include "hlv_core_bfm.svh"

endpackage
