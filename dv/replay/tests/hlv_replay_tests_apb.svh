// Directed tests of the replay registers

// Reset values, read-write fields, reserved bits and byte strobes
task automatic test_apb_register_map();
  logic [31:0] data;
  bit error;
  start_test("apb_register_map");
  expect_register(RegId, ReplayIdValue, "ID");
  expect_register(RegCtrl, ReplayCtrlEnable, "CTRL reset");
  expect_register(RegStatus, StatusReset, "STATUS reset");
  expect_register(RegErrors, 0, "ERRORS reset");
  expect_register(RegClear, 0, "CLEAR is write-only and reads 0");
  for (int thread = 0; thread < 2; thread++) begin
    for (int index = 0; index < NumCounters; index++) begin
      expect_register(replay_counter_address(thread, index, 0), 0, "counter LO reset");
      expect_register(replay_counter_address(thread, index, 1), 0, "counter HI reset");
    end
  end

  // CTRL fields and reserved bits
  write_register(RegCtrl, 32'hFFFF_FFFF);
  expect_register(RegCtrl, 32'h3, "CTRL reserved bits read 0");
  write_register(RegCtrl, 32'h2);
  expect_register(RegCtrl, 32'h2, "CTRL REFETCH_ONLY alone");

  // Byte strobes
  bus_access(1, RegCtrl, 32'h1, data, error, 4'b0000);
  check(!error, "PSLVERR on a write without strobes");
  expect_register(RegCtrl, 32'h2, "CTRL after a write without strobes");
  bus_access(1, RegCtrl, 32'h0000_0101, data, error, 4'b0010);
  expect_register(RegCtrl, 32'h2, "CTRL after a write of byte 1 only");
  bus_access(1, RegCtrl, 32'h0000_0101, data, error, 4'b0001);
  expect_register(RegCtrl, 32'h1, "CTRL after a write of byte 0");
  finish_test("apb_register_map");
endtask

// PSLVERR cases, each without effect
task automatic test_apb_errors();
  logic [31:0] data;
  bit error;
  int unmapped[$] = '{'h014, 'h018, 'h0FC, 'h158, 'h15C, 'h1FC, 'h258, 'h25C, 'h300, 'hFFC};
  start_test("apb_errors");
  foreach (unmapped[i]) begin
    bus_access(0, 12'(unmapped[i]), '0, data, error);
    check(error, $sformatf("no PSLVERR on read of unmapped 0x%03h", unmapped[i]));
    bus_access(1, 12'(unmapped[i]), '1, data, error);
    check(error, $sformatf("no PSLVERR on write of unmapped 0x%03h", unmapped[i]));
  end

  // Misaligned
  bus_access(0, RegCtrl + 1, '0, data, error);
  check(error, "no PSLVERR on misaligned read");
  bus_access(1, RegCtrl + 2, 32'h0, data, error);
  check(error, "no PSLVERR on misaligned write");
  expect_register(RegCtrl, ReplayCtrlEnable, "CTRL after a misaligned write");

  // Read-only registers
  bus_access(1, RegId, 32'h0, data, error);
  check(error, "no PSLVERR on write of ID");
  bus_access(1, RegStatus, 32'h0, data, error);
  check(error, "no PSLVERR on write of STATUS");
  bus_access(1, replay_counter_address(0, CntGranted, 0), 32'h5, data, error);
  check(error, "no PSLVERR on write of CNT0_LO");
  bus_access(1, replay_counter_address(1, CntErrors, 1), 32'h5, data, error);
  check(error, "no PSLVERR on write of CNT10_HI of thread 1");
  expect_register(RegId, ReplayIdValue, "ID after a write");
  expect_register(replay_counter_address(0, CntGranted, 0), 0, "counter after a write");

  // Unprivileged accesses
  bus_access(1, RegCtrl, 32'h0, data, error, 4'hF, 3'b000);
  check(error, "no PSLVERR on unprivileged write");
  bus_access(0, RegCtrl, '0, data, error, 4'hF, 3'b010);
  check(error, "no PSLVERR on unprivileged read");
  expect_register(RegCtrl, ReplayCtrlEnable, "CTRL after an unprivileged write");
  advance();
  expect_credit(0, 16, "credits after the refused writes");
  finish_test("apb_errors");
endtask

// Sticky errors: set, read from the next cycle, cleared by writing 1
task automatic test_apb_errors_rw1c();
  logic [31:0] data;
  bit error;
  start_test("apb_errors_rw1c");
  dispatch_loads(0, 0, 16, 0);

  // c: a load beyond the credit, with the setup phase of a read; c+1: access
  put_dispatch(0, 16, 16, 1);
  put_bus(0, 0, RegErrors, '0);
  advance();
  put_bus(1, 0, RegErrors, '0);
  advance();
  check(seen.prdata == error_bit(0, KindNoCredit),
        $sformatf("ERRORS 0x%08h in the cycle after the error", seen.prdata));

  // ERR_VERDICT of thread 1
  put_verdict(1, 40, 1);
  advance_idle(3);
  expect_register(RegErrors, error_bit(0, KindNoCredit) | error_bit(1, KindVerdict), "two bits");

  // Write 0, write without strobes, write 1
  write_register(RegErrors, 32'h0);
  expect_register(RegErrors, 32'h21, "writing 0 keeps the bits");
  bus_access(1, RegErrors, 32'h21, data, error, 4'b0000);
  expect_register(RegErrors, 32'h21, "a write without strobes keeps the bits");
  write_register(RegErrors, error_bit(0, KindNoCredit));
  expect_register(RegErrors, error_bit(1, KindVerdict), "bit 0 cleared");

  // Clear bit 0 in the cycle of a new error: it stays set
  put_bus(0, 1, RegErrors, error_bit(0, KindNoCredit));
  advance();
  put_bus(1, 1, RegErrors, error_bit(0, KindNoCredit));
  put_dispatch(0, 17, 17, 1);
  advance();
  expect_register(RegErrors, error_bit(0, KindNoCredit) | error_bit(1, KindVerdict),
                  "error in the clearing cycle sets the bit again");
  write_register(RegErrors, '1);
  expect_register(RegErrors, 0, "all cleared");
  expect_counter(0, CntErrors, 2, "two errors of thread 0");
  expect_counter(1, CntErrors, 1, "one error of thread 1");
  expect_counter(0, CntNoToken, 2, "two loads without token");
  finish_test("apb_errors_rw1c");
endtask

// CLEAR wipes every counter, including the events of its own cycle
task automatic test_apb_clear();
  logic [47:0] value;
  start_test("apb_clear");

  // Events on several counters of both threads
  put_dispatch(0, 0, 0, 1);
  put_dispatch(0, 1, 1, 0, 0);
  put_dispatch(1, 0, 300, 1);
  advance();
  put_issue(0, 0);
  put_issue(1, 0);
  advance();
  put_issue(0, 1);
  advance();
  put_verdict(0, 0, 1);
  put_verdict(1, 0, 0);
  advance();
  drain();
  expect_counter(0, CntGranted, 1, "before CLEAR");
  expect_counter(0, CntAccepted, 1, "before CLEAR");

  // Grants in the cycle before CLEAR, in its access cycle and after it
  put_dispatch(0, 2, 2, 1);
  put_bus(0, 1, RegClear, 32'h1);
  advance();
  put_dispatch(0, 3, 3, 1);
  put_bus(1, 1, RegClear, 32'h1);
  advance();
  check(seen.pready && !seen.pslverr, "CLEAR write");
  put_dispatch(0, 4, 4, 1);
  advance();
  advance_idle(3);
  for (int thread = 0; thread < 2; thread++) begin
    for (int index = 0; index < NumCounters; index++) begin
      read_counter(thread[0], index, value);
      if (thread == 0 && index == CntGranted)
        check(value == 1, $sformatf("GRANTED %0d after CLEAR, expected only the later grant", value));
      else check(value == 0, $sformatf("counter %0d of T%0d is %0d after CLEAR", index, thread, value));
    end
  end
  finish_test("apb_clear");
endtask

// Counter halves and the holding register; a read sees events two cycles old
task automatic test_apb_counter_hold();
  logic [31:0] data;
  start_test("apb_counter_hold");

  // c: grant with the setup phase; c+1: access does not see it yet
  put_dispatch(0, 0, 0, 1);
  put_bus(0, 0, replay_counter_address(0, CntGranted, 0), '0);
  advance();
  put_bus(1, 0, replay_counter_address(0, CntGranted, 0), '0);
  advance();
  check(seen.prdata == 0, $sformatf("GRANTED %0d one cycle after the grant", seen.prdata));

  // c: grant; c+2: access sees it
  put_dispatch(0, 1, 1, 1);
  advance();
  put_bus(0, 0, replay_counter_address(0, CntGranted, 0), '0);
  advance();
  put_bus(1, 0, replay_counter_address(0, CntGranted, 0), '0);
  advance();
  check(seen.prdata == 2, $sformatf("GRANTED %0d two cycles after the second grant", seen.prdata));

  // HI of any counter returns the holding register loaded by the last LO read
  read_register(replay_counter_address(0, CntGranted, 0), data);
  check(data == 2, "GRANTED LO");
  read_register(replay_counter_address(1, CntNoToken, 1), data);
  check(data == 0, $sformatf("holding register 0x%08h, counter below 2^32", data));
  read_register(replay_counter_address(0, CntGranted, 1), data);
  check(data == 0, $sformatf("GRANTED HI 0x%08h", data));
  finish_test("apb_counter_hold");
endtask
