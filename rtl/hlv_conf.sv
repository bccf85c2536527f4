// Confidence counters and value selection

module hlv_conf
  import hlv_pkg::*;
#(
    // The counter tables have the same size in every configuration
    /* verilator lint_off UNUSEDPARAM */
    parameter hlv_cfg_t Cfg = HlvCfgDefault
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk_i,
    input logic rst_ni,
    input hlv_conf_req_t [NumLookupPorts-1:0] conf_req_i,
    output logic [NumLookupPorts-1:0] conf_predict_o,
    output logic [NumLookupPorts-1:0][SlotBits-1:0] conf_slot_o,
    output logic [NumThreads-1:0][NumSlots-1:0][NumLookupPorts-1:0] counter_rd_en_o,
    output logic [NumThreads-1:0][NumSlots-1:0][NumLookupPorts-1:0][CounterRowBits-1:0] counter_rd_row_o,
    input hlv_counter_row_t [NumThreads-1:0][NumSlots-1:0][NumLookupPorts-1:0] counter_rd_data_i,
    input hlv_counter_write_t [NumThreads-1:0][NumSlots-1:0] counter_write_i
);

  localparam int unsigned CounterSelBits = HistBits - CounterRowBits;
  localparam logic [CounterBits-1:0] MaxFourBit = 5'd15;
  localparam logic [CounterBits-1:0] ThresholdFourBit = 5'd9;
  localparam logic [CounterBits-1:0] ThresholdFiveBit = 5'd16;

  typedef logic [CounterBits-1:0] counter_t;

  // C1 signals
  logic [NumLookupPorts-1:0][NumSlots-1:0] slot_read;
  logic [NumLookupPorts-1:0][NumSlots-1:0] forward;
  hlv_counter_row_t [NumLookupPorts-1:0][NumSlots-1:0] forward_row;

  // C2 registers
  logic [NumLookupPorts-1:0] valid_q;
  logic [NumLookupPorts-1:0] thread_q;
  hlv_profile_e [NumLookupPorts-1:0] profile_q;
  logic [NumLookupPorts-1:0][NumSlots-1:0] slot_valid_q;
  logic [NumLookupPorts-1:0][NumSlots-1:0][CounterSelBits-1:0] counter_sel_q;
  logic [NumLookupPorts-1:0][NumSlots-1:0] forward_q;
  hlv_counter_row_t [NumLookupPorts-1:0][NumSlots-1:0] forward_row_q;

  // C2 signals
  counter_t [NumLookupPorts-1:0][NumSlots-1:0] counter;
  logic [NumLookupPorts-1:0][NumSlots-1:0] confident;
  logic [NumLookupPorts-1:0][NumSlots-1:0] winner;
  logic [NumLookupPorts-1:0] predict;

  // Mark the slots that take part
  always_comb begin
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (conf_req_i[port].last_value) begin
          slot_read[port][slot] = conf_req_i[port].valid && (slot == 0);
        end else begin
          slot_read[port][slot] = conf_req_i[port].valid &&
              (CountBits'(slot) <= conf_req_i[port].count_m1);
        end
      end
    end
  end

  // Read each slot's counter row on the port's own copy
  always_comb begin
    for (int unsigned thread = 0; thread < NumThreads; thread++) begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        for (int unsigned port = 0; port < NumLookupPorts; port++) begin
          counter_rd_en_o[thread][slot][port] = slot_read[port][slot] &&
              (conf_req_i[port].thread == 1'(thread));
          counter_rd_row_o[thread][slot][port] =
              conf_req_i[port].hist[slot][HistBits-1:CounterSelBits];
        end
      end
    end
  end

  // Forward a counter write to the row being read
  // The macro leaves a read of the row being written undefined, and every
  // counter write carries a whole row, so the written row replaces the read.
  always_comb begin
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        forward[port][slot] = counter_write_i[conf_req_i[port].thread][slot].en &&
            (counter_write_i[conf_req_i[port].thread][slot].row ==
             conf_req_i[port].hist[slot][HistBits-1:CounterSelBits]);
        forward_row[port][slot] = counter_write_i[conf_req_i[port].thread][slot].data;
      end
    end
  end

  // Register the request valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumLookupPorts; port++) begin
        valid_q[port] <= conf_req_i[port].valid;
      end
    end
  end

  // Register the request fields
  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      if (conf_req_i[port].valid) begin
        thread_q[port] <= conf_req_i[port].thread;
        profile_q[port] <= conf_req_i[port].profile;
        slot_valid_q[port] <= slot_read[port];
        forward_q[port] <= forward[port];
        forward_row_q[port] <= forward_row[port];
        for (int unsigned slot = 0; slot < NumSlots; slot++) begin
          counter_sel_q[port][slot] <= conf_req_i[port].hist[slot][CounterSelBits-1:0];
        end
      end
    end
  end

  // Pick and clamp each slot's counter
  always_comb begin
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        hlv_counter_row_t row;
        counter_t         raw;
        if (forward_q[port][slot]) begin
          row = forward_row_q[port][slot];
        end else begin
          row = counter_rd_data_i[thread_q[port]][slot][port];
        end
        raw = row[counter_sel_q[port][slot]*CounterBits+:CounterBits];
        if (!slot_valid_q[port][slot]) begin
          counter[port][slot] = '0;
        end else if (profile_q[port] == ProfileFourBit && raw > MaxFourBit) begin
          counter[port][slot] = MaxFourBit;
        end else begin
          counter[port][slot] = raw;
        end
      end
    end
  end

  // Compare each counter with the threshold
  // The winner is the highest counter, so a prediction needs only some slot
  // at the threshold, which keeps the threshold off the maximum's path.
  always_comb begin
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (profile_q[port] == ProfileFourBit) begin
          confident[port][slot] = counter[port][slot] >= ThresholdFourBit;
        end else begin
          confident[port][slot] = counter[port][slot] >= ThresholdFiveBit;
        end
      end
      predict[port] = valid_q[port] && |confident[port];
    end
  end

  // Find the highest counter, ties to the younger slot
  always_comb begin
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        winner[port][slot] = 1'b1;
        for (int unsigned other = 0; other < NumSlots; other++) begin
          if (other < slot) begin
            winner[port][slot] &= counter[port][slot] > counter[port][other];
          end else if (other > slot) begin
            winner[port][slot] &= counter[port][slot] >= counter[port][other];
          end
        end
      end
    end
  end

  // Encode the winning slot. The lookup selects its value, so that the hit
  // row is multiplexed once per port.
  always_comb begin
    for (int unsigned port = 0; port < NumLookupPorts; port++) begin
      conf_predict_o[port] = predict[port];
      conf_slot_o[port] = '0;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (winner[port][slot]) begin
          conf_slot_o[port] |= SlotBits'(slot);
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar port = 0; port < NumLookupPorts; port++) begin : g_assert_port
    counter_t winner_counter;
    counter_t threshold;
    logic     one_winner;

    always_comb begin
      winner_counter = '0;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        winner_counter |= {CounterBits{winner[port][slot]}} & counter[port][slot];
      end
      threshold  = profile_q[port] == ProfileFourBit ? ThresholdFourBit : ThresholdFiveBit;
      one_winner = $onehot(winner[port]);
    end

    // Slot 0 is read for every request
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        conf_req_i[port].valid |-> counter_rd_en_o[conf_req_i[port].thread][0][port]);

    // Exactly one slot wins
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[port] |-> one_winner);

    // Predict only for a request, at the threshold
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        conf_predict_o[port] |-> valid_q[port] && winner_counter >= threshold);

    // Name the one winning slot
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[port] |-> winner[port][conf_slot_o[port]]);

    for (genvar slot = 0; slot < NumSlots; slot++) begin : g_assert_slot
      logic tie_below;

      always_comb begin
        tie_below = 1'b0;
        for (int other = 0; other < NumSlots; other++) begin
          if (other < slot) begin
            tie_below |= counter[port][other] == counter[port][slot];
          end
        end
      end

      // Take the highest counter, a tie going to the younger slot
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          valid_q[port] |-> winner_counter >= counter[port][slot]);
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          valid_q[port] && winner[port][slot] |-> !tie_below);

      for (genvar thread = 0; thread < NumThreads; thread++) begin : g_assert_thread
        logic row_known;

        assign row_known = !$isunknown(counter_rd_row_o[thread][slot][port]);

        // Read only the requesting thread's rows, at known addresses
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            counter_rd_en_o[thread][slot][port] |->
            conf_req_i[port].valid && conf_req_i[port].thread == 1'(thread) && row_known);
      end
    end
  end
`endif

endmodule
