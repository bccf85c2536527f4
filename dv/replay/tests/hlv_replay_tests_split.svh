// Directed replay tests of the barrier's split group

// Dispatch a predicted load and its consumers in program order, four a cycle, then issue them
task automatic split_setup(bit thread, int load_rob, int consumers[$], int first_register);
  int robs[$];
  put_dispatch(thread, load_rob, first_register, 1);
  foreach (consumers[i]) begin
    put_dispatch(thread, consumers[i], first_register + 1 + i, 0, first_register);
    if (dispatch_used == NumDispatch) advance();
  end
  if (dispatch_used != 0) advance();
  robs.push_back(load_rob);
  foreach (consumers[i]) robs.push_back(consumers[i]);
  issue_all(thread, robs);
endtask

// Mispredict the load and stop before the first request, the barrier one past the load
task automatic split_mispredict(bit thread, int load_rob, string what);
  $display("directed: %s, T%0d mispredict of 0x%03h at cycle %0d, barrier 0x%03h", what, thread,
           load_rob, now, (load_rob + 1) & 'h1ff);
  put_verdict(thread, load_rob, 1);
  advance();
  advance();
  expect_barrier(thread, 1, load_rob, {what, ", v+1"});
  advance();
  check(shown_all() == 0, {what, ", request in v+2"});
endtask

// Accept everything, then check one replay of every consumer and the barrier dropped
task automatic split_finish(bit thread, int consumers[$], string what);
  drain();
  expect_barrier(thread, 0, 0, {what, ", drained"});
  foreach (consumers[i]) expect_accepted_once(thread, consumers[i], what);
  check(model.pending_count(thread) == 0, {what, ", entries still pending"});
  expect_register(RegErrors, 0, {what, ", no protocol error"});
endtask

// The lower part of the barrier's group becomes a range only while it holds an entry that
// was not shown in the cycle before, and then it comes after the upper part
task automatic test_barrier_split_group_order();
  int consumers[$];
  int lower[$];
  int upper[$];
  int none[$];
  start_test("barrier_split_group_order");

  // Split group 3 at offset 10, with two consumers above the barrier and four on the next lap below
  upper = '{'h03a, 'h03b};
  lower = '{'h130, 'h131, 'h132, 'h133};
  consumers = {upper, lower};
  split_setup(0, 'h039, consumers, 100);
  split_mispredict(0, 'h039, "offset 10");

  // Refuse, so that the two parts take turns once the upper part is shown
  advance();
  expect_shown(0, '{'h03a, 'h03b, 'h130, 'h131}, "offset 10, v+3, upper part then lower part");
  advance();
  expect_shown(0, lower, "offset 10, v+4, only the lower part has an entry not shown");
  advance();
  expect_shown(0, upper, "offset 10, v+5, only the upper part has an entry not shown");
  advance();
  expect_shown(0, lower, "offset 10, v+6, the lower part again");

  // Accept the upper part, then the lower part alone
  put_ready('1);
  advance();
  expect_shown(0, upper, "offset 10, v+7, the upper part again, accepted");
  put_ready('1);
  advance();
  expect_shown(0, lower, "offset 10, v+8, the lower part after the upper part");
  split_finish(0, consumers, "offset 10");

  // Split group 2 at offset 15, with a consumer above the barrier and one on the next lap at
  // offset 1. Offset 14 on the next lap, the load's own index, takes a reader of the upper
  // consumer's stale result, which is pending from its issue on.
  start_test("barrier_split_group_order");
  split_setup(0, 'h02e, '{'h02f, 'h121}, 110);
  split_mispredict(0, 'h02e, "offset 15");
  put_dispatch(0, 'h12e, 113, 0, 111);
  advance();
  expect_shown(0, '{'h02f, 'h121}, "offset 15, v+3, upper part then lower part");
  put_issue(0, 'h12e);
  advance();
  check(model.is_pending(0, 'h12e & 'hff), "offset 15: the reader of the stale register is not pending");
  expect_shown(0, none, "offset 15, v+4, every entry was shown in v+3");

  // Accept the consumer on the next lap at offset 1, which leaves offset 14 alone below
  put_accept(0, '{'h121});
  advance();
  expect_shown(0, '{'h02f, 'h121, 'h12e}, "offset 15, v+5, both parts");
  advance();
  expect_shown(0, none, "offset 15, v+6, every entry was shown in v+5");
  advance();
  expect_shown(0, '{'h02f, 'h12e}, "offset 15, v+7, offset 14 alone in the lower part");
  advance();
  expect_shown(0, none, "offset 15, v+8, every entry was shown in v+7");
  split_finish(0, '{'h02f, 'h121, 'h12e}, "offset 15");

  // Split group 5 at offset 1, where only the load's index lies below the barrier. The group
  // after the barrier's group comes between the two parts.
  start_test("barrier_split_group_order");
  upper = '{'h051, 'h053, 'h05e, 'h05f};
  split_setup(0, 'h050, {upper, '{'h060, 'h061}}, 120);
  split_mispredict(0, 'h050, "offset 1");
  put_dispatch(0, 'h150, 127, 0, 121);
  advance();
  expect_shown(0, upper, "offset 1, v+3, upper part");
  put_issue(0, 'h150);
  advance();
  expect_shown(0, '{'h060, 'h061}, "offset 1, v+4, the next group");
  advance();
  expect_shown(0, upper, "offset 1, v+5, upper part again");
  advance();
  expect_shown(0, '{'h060, 'h061, 'h150}, "offset 1, v+6, the next group and then the lower part");
  put_accept(0, '{'h051, 'h053, 'h05e});
  advance();
  expect_shown(0, upper, "offset 1, v+7, upper part again");
  advance();
  expect_shown(0, '{'h060, 'h061, 'h150}, "offset 1, v+8, the upper part was shown in v+7");
  advance();
  expect_shown(0, '{'h05f}, "offset 1, v+9, the rest of the upper part");
  split_finish(0, {upper, '{'h060, 'h061, 'h150}}, "offset 1");

  // Split group 0 of thread 1 at offset 8, with five consumers above the barrier, two in the
  // next group and seven on the next lap below, while thread 0 has pending entries of its
  // own. The model checks the slots of every cycle while the core accepts slot 0 in every
  // third cycle.
  start_test("barrier_split_group_order");
  upper = '{'h008, 'h009, 'h00a, 'h00b, 'h00c};
  lower = '{'h100, 'h101, 'h102, 'h103, 'h104, 'h105, 'h106};
  split_setup(1, 'h007, {upper, '{'h010, 'h011}, lower}, 200);
  split_setup(0, 'h0c7, '{'h0c8, 'h0c9, 'h0ca}, 300);
  put_verdict(0, 'h0c7, 1);
  split_mispredict(1, 'h007, "offset 8");
  for (int i = 0; i < 40 && model.pending_count(1) != 0; i++) begin
    put_ready(i % 3 == 2 ? 4'b0001 : 4'b0000);
    advance();
  end
  split_finish(1, {upper, '{'h010, 'h011}, lower}, "offset 8");
  for (int rob = 'h0c8; rob <= 'h0ca; rob++) expect_accepted_once(0, rob, "offset 8, thread 0");
  finish_test("barrier_split_group_order");
endtask

// Step a 32-bit xorshift generator, so that the sweep is the same on every simulator
function automatic int unsigned sweep_random(inout int unsigned state, input int unsigned range);
  state ^= state << 13;
  state ^= state >> 17;
  state ^= state << 5;
  return state % range;
endfunction

// One thread's part of a sweep case. Load L splits group Group at Offset. Its consumers lie
// above the barrier, in the groups after it, and on the next lap in the group behind it and
// below the barrier. An older load L0 below L in its group or in the group behind, when
// there is one, has consumers between itself and L, and the next lap then stays behind L0.
task automatic sweep_program(bit thread, int group, int offset, bit older_load, inout int unsigned state,
                             output int load_rob, output int older_rob, output int consumers[$],
                             output int youngest);
  int register_base;
  int older_consumers[$];
  int limit;
  register_base = thread ? 300 : 100;
  load_rob = 16 * group + offset - 1;
  older_rob = -1;
  if (older_load && offset >= 3 && sweep_random(state, 2) == 0) older_rob = 16 * group + sweep_random(state, offset - 2);
  else if (older_load) older_rob = 16 * (group - 1) + 1 + sweep_random(state, 14);
  consumers.delete();

  // Pick the consumers of L0
  if (older_load)
    for (int rob = older_rob + 1; rob < load_rob; rob++)
      if (sweep_random(state, 3) == 0) older_consumers.push_back(rob);

  // Pick the consumers of L, ahead of the barrier first
  for (int rob = load_rob + 1; rob < 16 * group + 16; rob++)
    if (sweep_random(state, 2) == 0) consumers.push_back(rob);
  for (int rob = 16 * group + 16; rob < 16 * group + 48 && rob < 256; rob++)
    if (sweep_random(state, 4) == 0) consumers.push_back(rob);
  limit = older_load ? older_rob : load_rob;
  for (int rob = 16 * (group - 1); rob < limit; rob++)
    if (sweep_random(state, 3) == 0) consumers.push_back('h100 | rob);
  if (consumers.size() == 0) consumers.push_back(load_rob + 1 < 16 * group + 16 ? load_rob + 1 : load_rob + 17);
  youngest = consumers[consumers.size()-1];

  // Dispatch in program order, then issue everything
  if (older_load) put_dispatch(thread, older_rob, register_base, 1);
  foreach (older_consumers[i]) begin
    if (dispatch_used == NumDispatch) advance();
    put_dispatch(thread, older_consumers[i], register_base + 64 + i, 0, register_base);
  end
  if (dispatch_used == NumDispatch) advance();
  put_dispatch(thread, load_rob, register_base + 1, 1);
  foreach (consumers[i]) begin
    if (dispatch_used == NumDispatch) advance();
    put_dispatch(thread, consumers[i], register_base + 2 + i, 0, register_base + 1);
  end
  advance();
  if (older_load) put_issue(thread, older_rob);
  foreach (older_consumers[i]) begin
    if (issue_used == NumIssue) advance();
    put_issue(thread, older_consumers[i]);
  end
  if (issue_used == NumIssue) advance();
  put_issue(thread, load_rob);
  foreach (consumers[i]) begin
    if (issue_used == NumIssue) advance();
    put_issue(thread, consumers[i]);
  end
  advance();
  foreach (older_consumers[i]) consumers.push_back(older_consumers[i]);
endtask

// Barrier offsets 0 to 15 in both threads with pending entries on both sides of the
// barrier and a core that takes requests at random. In some cases an older mispredict
// moves the barrier down its group or into the group behind while entries are pending on
// both sides of it, and readers of stale results join the youngest entries. The model
// checks the request slots of every cycle against the select order of the specification.
task automatic test_barrier_split_sweep();
  int unsigned state;
  int unsigned cases;
  state = 32'h2545_f491;
  cases = 0;
  for (int offset = 0; offset < 16; offset++) begin
    for (int variant = 0; variant < 4; variant++) begin
      int group[2];
      int split[2];
      bit older[2];
      int load_rob[2];
      int older_rob[2];
      int consumers[2][$];
      int readers[2][$];
      int reader_source[2][$];
      int picked[$];
      int youngest[2];
      int move_cycle[2];
      int reader_cycle[2];
      string what;
      start_test("barrier_split_sweep");

      // Set up both threads, thread 1 at another offset
      split = '{offset, (offset + 5 + 3 * variant) % 16};
      for (int t = 0; t < 2; t++) begin
        group[t] = 2 + sweep_random(state, 12);
        older[t] = variant == 3 || (variant == 1 && t == 1) || (variant == 2 && t == 0);
        sweep_program(t, group[t], split[t], older[t], state, load_rob[t], older_rob[t], picked, youngest[t]);
        consumers[t] = picked;
        move_cycle[t] = older[t] ? sweep_random(state, 8) : -1;
        reader_cycle[t] = sweep_random(state, 12);
      end
      what = $sformatf("case %0d, T0 L 0x%03h with %0d consumers, T1 L 0x%03h with %0d consumers",
                       cases, load_rob[0], consumers[0].size(), load_rob[1], consumers[1].size());
      $display("directed barrier_split_sweep: %s, L0 0x%03h and 0x%03h", what, older_rob[0], older_rob[1]);

      // Mispredict both loads, then take requests at random
      put_verdict(0, load_rob[0], 1);
      put_verdict(1, load_rob[1], 1);
      advance();
      for (int i = 0; i < 24; i++) begin
        for (int t = 0; t < 2; t++) begin
          if (i == move_cycle[t]) put_verdict(t, older_rob[t], 1);

          // Issue the readers of registers that are still stale
          if (i == reader_cycle[t] + 1)
            foreach (readers[t][j])
              if (model.stale(reader_source[t][j])) put_issue(t, readers[t][j]);

          // Dispatch up to two readers of stale results after the youngest entry
          if (i == reader_cycle[t])
            for (int j = 0; j < 2; j++) begin
              int rob;
              int source;
              rob = (youngest[t] + 1) & 'h1ff;
              source = (t ? 300 : 100) + 2 + sweep_random(state, consumers[t].size());
              if (((rob - (older[t] ? older_rob[t] : load_rob[t])) & 'h1ff) >= 256 || !model.stale(source)) continue;
              put_dispatch(t, rob, (t ? 300 : 100) + 100 + j, 0, source);
              readers[t].push_back(rob);
              reader_source[t].push_back(source);
              youngest[t] = rob;
            end
        end
        put_ready(4'(sweep_random(state, 16) & sweep_random(state, 16)));
        advance();
        for (int t = 0; t < 2; t++)
          if (older[t] && i == move_cycle[t] + 1) expect_barrier(t, 1, older_rob[t], {what, ", moved barrier"});
      end

      // Drain, then check one replay of every consumer, at most one of every reader, no error
      drain();
      for (int t = 0; t < 2; t++) begin
        foreach (consumers[t][i]) expect_accepted_once(t, consumers[t][i], what);
        foreach (readers[t][i])
          check(times_accepted(t, readers[t][i]) <= 1, $sformatf("%s: reader 0x%03h replayed twice", what, readers[t][i]));
        check(model.pending_count(t) == 0, {what, ", entries still pending"});
      end
      expect_register(RegErrors, 0, {what, ", no protocol error"});
      cases++;
    end
  end
  $display("directed barrier_split_sweep: %0d cases", cases);
  finish_test("barrier_split_sweep");
endtask
