// Register map of the trace testbench

package tb_trace_regs_pkg;

  import "DPI-C" function int unsigned tb_register(input string name);
  import "DPI-C" function int unsigned tb_counter_low(
    input int unsigned thread,
    input int unsigned index
  );
  import "DPI-C" function int unsigned tb_counter_high(
    input int unsigned thread,
    input int unsigned index
  );

  // Event counters in the order of the software header, checked at start
  typedef enum int unsigned {
    CntLookups = 0,
    CntPredictions = 1,
    CntCorrect = 2,
    CntIncorrect = 3,
    CntCommitted = 4,
    CntRsnOff = 5,
    CntRsnInit = 6,
    CntRsnSuppressed = 7,
    CntRsnNoVpq = 8,
    CntRsnBankConflict = 9,
    CntRsnTagMiss = 10,
    CntRsnLowConf = 11,
    CntDropQueueFull = 12,
    CntDropStale = 13,
    CntDropSuppressed = 14,
    CntDropProtocol = 15,
    CntAllocations = 16,
    CntRefusals = 17,
    CntTrained = 18
  } counter_e;

  localparam int unsigned NumCounters = 19;

  localparam string CounterNames[NumCounters] = '{
      "LOOKUPS",
      "PREDICTIONS",
      "CORRECT",
      "INCORRECT",
      "COMMITTED",
      "RSN_OFF",
      "RSN_INIT",
      "RSN_SUPPRESSED",
      "RSN_NO_VPQ",
      "RSN_BANK_CONFLICT",
      "RSN_TAG_MISS",
      "RSN_LOW_CONF",
      "DROP_QUEUE_FULL",
      "DROP_STALE",
      "DROP_SUPPRESSED",
      "DROP_PROTOCOL",
      "ALLOCATIONS",
      "REFUSALS",
      "TRAINED"
  };

  // Look up a header field, failing on a name the header lacks
  function automatic int unsigned register_field(string name);
    int unsigned value = tb_register(name);
    if (value == '1) $fatal(1, "register field %s is not in the software header", name);
    return value;
  endfunction

endpackage
