// Reference model extensions

// Lookup request paired with its response
typedef struct {
  longint cycle;
  int port;
  hlv_lookup_req_t req;
  hlv_lookup_rsp_t rsp;
  bit [31:0] ctrl;
} tb_ext_pair_t;

tb_ext_pair_t ext_pairs[$];
tb_inputs_t ext_history[4];
bit ext_ready_history[4];
bit [31:0] ext_ctrl_history[4];
bit [31:0] ext_ctrl;
bit ext_monitor_running;

// Track CTRL from the port and pair each response with its request
function automatic void ext_record(tb_inputs_t in, tb_outputs_t out, longint now);
  tb_ext_pair_t pair;
  bit [31:0] fields;
  for (int k = 3; k > 0; k--) begin
    ext_history[k] = ext_history[k-1];
    ext_ready_history[k] = ext_ready_history[k-1];
    ext_ctrl_history[k] = ext_ctrl_history[k-1];
  end
  ext_history[0] = in;
  ext_ready_history[0] = in.rst_n && out.ready;
  ext_ctrl_history[0] = ext_ctrl;
  fields = reg_key(KeyCtrlEnable) | reg_key(KeyCtrlLastValue) | reg_key(KeyCtrlProfile) |
      reg_key(KeyCtrlSharing);
  if (!in.rst_n) ext_ctrl = reg_key(KeyCtrlReset);
  else if (in.psel && in.penable && in.pwrite && out.ready && !out.pslverr &&
           in.paddr == ApbAddrBits'(reg_key(
          KeyRegCtrl
      ))) begin
    for (int b = 0; b < 4; b++) if (in.pstrb[b]) ext_ctrl[8*b+:8] = in.pwdata[8*b+:8];
    ext_ctrl &= fields;
  end
  for (int p = 0; p < NumLookupPorts; p++) begin
    if (!ext_history[3].lookup[p].valid || !ext_ready_history[3]) continue;
    pair.cycle = now - 3;
    pair.port  = p;
    pair.req   = ext_history[3].lookup[p];
    pair.rsp   = out.rsp[p];
    pair.ctrl  = ext_ctrl_history[3];
    ext_pairs.push_back(pair);
  end
endfunction

task automatic ext_monitor_start();
  if (ext_monitor_running) return;
  ext_monitor_running = 1;
  ext_ctrl = reg_key(KeyCtrlReset);
  fork
    forever begin
      @(cycle_end);
      ext_record(last_in, last_out, cycle - 1);
    end
  join_none
endtask

// Response to the lookup of one thread and ROB id, newest first
function automatic bit ext_find_pair(int thread, bit [RobIdBits-1:0] rob_id,
                                     output tb_ext_pair_t pair);
  for (int i = ext_pairs.size() - 1; i >= 0; i--) begin
    if (ext_pairs[i].req.thread == thread && ext_pairs[i].req.rob_id == rob_id) begin
      pair = ext_pairs[i];
      return 1;
    end
  end
  return 0;
endfunction

// Expected register map, written from the register table of the specification
function automatic int ext_reg_access(int address);
  // Return 0 unmapped, 1 read-only, 2 read-write, 3 write-only
  if (address == reg_key(KeyRegCtrl) || address == reg_key(KeyRegCaps)) return 2;
  if (address == reg_key(KeyRegInval) || address == reg_key(KeyRegClear)) return 3;
  if (address == reg_key(
          KeyRegId
      ) || address == reg_key(
          KeyRegStatus
      ) || address == reg_key(
          KeyRegWalkMaskLo
      ) || address == reg_key(
          KeyRegWalkMaskHi
      ) || address == reg_key(
          KeyRegPendMaskLo
      ) || address == reg_key(
          KeyRegPendMaskHi
      ) || address == reg_key(
          KeyRegOcc0
      ) || address == reg_key(
          KeyRegOcc1
      ))
    return 1;
  for (int t = 0; t < NumThreads; t++)
  for (int i = 0; i < NumCounters; i++)
  if (address == hlv_regs_counter_offset(t, i, 0) || address == hlv_regs_counter_offset(t, i, 1))
    return 1;
  return 0;
endfunction
