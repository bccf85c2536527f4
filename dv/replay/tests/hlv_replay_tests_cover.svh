// Directed replay tests of the engine's cover points

// The youngest consumers wrap into the barrier's group below the barrier index
task automatic test_rate_requests_lower_part();
  start_test("rate_requests_lower_part");

  // Dispatch L 249, one consumer above the barrier and five at indices 241 to 245 of the next lap
  put_dispatch(0, 249, 100, 1);
  put_dispatch(0, 251, 101, 0, 100);
  put_dispatch(0, 497, 102, 0, 100);
  put_dispatch(0, 498, 103, 0, 100);
  advance();
  put_dispatch(0, 499, 104, 0, 100);
  put_dispatch(0, 500, 105, 0, 100);
  put_dispatch(0, 501, 106, 0, 100);
  put_issue(0, 249);
  advance();
  issue_all(0, '{251, 497, 498, 499, 500, 501});

  // Mispredict L, which splits the barrier's group at index 250
  put_verdict(0, 249, 1);
  advance();
  advance();
  expect_barrier(0, 1, 249, "v+1");
  advance();
  check(shown_all() == 0, "request in v+2");

  // Take the one candidate of the upper part, then the lower part as second range
  put_ready('1);
  advance();
  expect_shown(0, '{251, 497, 498, 499}, "v+3, upper part then lower part");
  put_ready('1);
  advance();
  expect_shown(0, '{500, 501}, "v+4, the rest of the lower part");
  drain();
  expect_accepted_once(0, 251, "consumer above the barrier");
  expect_accepted_once(0, 497, "lowest consumer of the lower part");
  expect_accepted_once(0, 501, "youngest consumer");
  expect_counter(0, CntAccepted, 6, "every consumer replayed once");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("rate_requests_lower_part");
endtask

// Thread 1 alone takes every token and then every request slot
task automatic test_slots_thread1_alone();
  start_test("slots_thread1_alone");

  // Take every token of thread 1 with sixteen predicted loads
  dispatch_loads(1, 0, 16, 300);
  advance();
  expect_credit(1, 0, "all tokens of thread 1 live");
  expect_credit(0, 16, "thread 0 untouched");

  // Dispatch six consumers of L 0
  for (int rob = 16; rob < 22; rob++) begin
    put_dispatch(1, rob, 300 + rob, 0, 300);
    if (dispatch_used == NumDispatch || rob == 21) advance();
  end
  issue_all(1, '{0, 16, 17, 18, 19, 20, 21});

  // Mispredict L 0
  put_verdict(1, 0, 1);
  advance();
  advance();
  expect_barrier(1, 1, 0, "v+1");
  advance();
  expect_credit(1, 1, "v+2, the token of L 0 freed");

  // Refuse every slot once, then accept
  put_ready('0);
  advance();
  expect_shown(1, '{16, 17, 18, 19}, "v+3, four slots of thread 1");
  drain();
  for (int rob = 16; rob < 22; rob++) expect_accepted_once(1, rob, "consumer of L 0");
  expect_counter(1, CntMispredicted, 1, "one mispredict");
  expect_counter(1, CntAccepted, 6, "every consumer replayed once");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("slots_thread1_alone");
endtask

// The first range lies behind the barrier's group and the second is its lower part
task automatic test_rate_requests_lower_behind();
  start_test("rate_requests_lower_behind");

  // Dispatch L 249 and consumers at indices 3, 4, 241 and 242 of the next lap
  put_dispatch(0, 249, 100, 1);
  put_dispatch(0, 259, 101, 0, 100);
  put_dispatch(0, 260, 102, 0, 100);
  put_dispatch(0, 497, 103, 0, 100);
  advance();
  put_dispatch(0, 498, 104, 0, 100);
  put_issue(0, 249);
  advance();
  issue_all(0, '{259, 260, 497, 498});

  // Mispredict L with nothing pending in the upper part of the barrier's group
  put_verdict(0, 249, 1);
  advance();
  advance();
  expect_barrier(0, 1, 249, "v+1");
  advance();
  check(shown_all() == 0, "request in v+2");
  put_ready('1);
  advance();
  expect_shown(0, '{259, 260, 497, 498}, "v+3, the group behind and then the lower part");
  drain();
  expect_accepted_once(0, 259, "first consumer behind the barrier's group");
  expect_accepted_once(0, 498, "youngest consumer");
  expect_counter(0, CntAccepted, 4, "every consumer replayed once");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("rate_requests_lower_behind");
endtask

// Two groups behind the barrier's group hold the pending entries, and nothing is ahead
task automatic test_rate_requests_two_groups_behind();
  start_test("rate_requests_two_groups_behind");

  // Dispatch L 249 and consumers at indices 3, 4 and 19 to 21 of the next lap
  put_dispatch(0, 249, 100, 1);
  put_dispatch(0, 259, 101, 0, 100);
  put_dispatch(0, 260, 102, 0, 100);
  put_dispatch(0, 275, 103, 0, 100);
  advance();
  put_dispatch(0, 276, 104, 0, 100);
  put_dispatch(0, 277, 105, 0, 100);
  put_issue(0, 249);
  advance();
  issue_all(0, '{259, 260, 275, 276, 277});

  // Mispredict L, so that the first two ranges are the groups at indices 0 and 16
  put_verdict(0, 249, 1);
  advance();
  advance();
  expect_barrier(0, 1, 249, "v+1");
  advance();
  check(shown_all() == 0, "request in v+2");
  put_ready('1);
  advance();
  expect_shown(0, '{259, 260, 275, 276}, "v+3, both groups behind the barrier's group");
  put_ready('1);
  advance();
  expect_shown(0, '{277}, "v+4, the rest of the second group");
  drain();
  expect_accepted_once(0, 275, "first consumer of the second group");
  expect_accepted_once(0, 277, "youngest consumer");
  expect_counter(0, CntAccepted, 5, "every consumer replayed once");
  expect_register(RegErrors, 0, "no protocol error");
  finish_test("rate_requests_two_groups_behind");
endtask
