// AFE_STATE and RX_LEVEL reads against the model at the cycle of each read, included in cec_tb_env

  localparam int WORD_AFE_STATE = 'h28;
  localparam int WORD_RX_LEVEL = 'h2c;

  // The loops write a block's state LOOP_WRITE_LAG cycles after its fbs_done_valid (datapath document,
  // Unit timing: the write comes 8 cycles after the last beat, which is one cycle before fbs_done_valid)
  localparam int LOOP_WRITE_LAG = 7;

  typedef struct {
    longint write;
    int block;
    int start_sym;
    int code;
    int level;
  } status_entry_t;

  typedef struct {
    int port;
    int word;
    longint first;
    longint done;
    bit [31:0] value;
    string what;
  } status_read_t;

  typedef struct {
    longint cycle;
    int start_sym;
  } status_run_t;

  // Jobs issued and not yet done, as SEQ with bit 4 set for a history-only job
  int status_issued[NUM_PORTS][$];

  // Loop state writes of processed blocks and model results of processed blocks, paired in order
  longint status_writes[NUM_PORTS][$];
  int status_write_seq[NUM_PORTS][$];
  status_entry_t status_results[NUM_PORTS][$];
  status_entry_t status_timeline[NUM_PORTS][$];
  longint status_last_write[NUM_PORTS];

  // Enables since the reset, and how far the AFE_STATE replay of the model has gone
  status_run_t status_runs[NUM_PORTS][$];
  int replay_run[NUM_PORTS];
  int replay_symbol[NUM_PORTS];
  int replay_entry[NUM_PORTS];
  int replay_stop[NUM_PORTS];
  bit replay_on[NUM_PORTS];
  int replay_start[NUM_PORTS];

  status_read_t status_reads[$];
  int status_checked[2];
  bit status_used = 0;

  // Reads that met an event: AFE_STATE at a strobe that carries a command or at the write of a block with
  // one, RX_LEVEL at the loop write of a block, each just before and just at the cycle
  int meet_strobe[2];
  int meet_write[2];
  int meet_level[2];

  function void status_reset();
    for (int p = 0; p < NUM_PORTS; p++) begin
      status_issued[p].delete();
      status_writes[p].delete();
      status_write_seq[p].delete();
      status_results[p].delete();
      status_timeline[p].delete();
      status_runs[p].delete();
      tap_done[p].delete();
      tap_stop[p].delete();
      replay_run[p] = 0;
      replay_symbol[p] = plant.sent[p];
      replay_entry[p] = 0;
      replay_stop[p] = 0;
      replay_on[p] = 0;
      replay_start[p] = 0;
      status_last_write[p] = 0;
    end
    tap_requests.delete();
    status_reads.delete();
  endfunction

  // Called for every slot and history-only job at its issue
  function void status_slot(bit [`CEC_DESC_W-1:0] desc);
    int port;
    port = int'(desc[`CEC_DESC_PORT]);
    status_issued[port].push_back(int'(desc[`CEC_DESC_SEQ]) | (desc[`CEC_DESC_HIST_ONLY] ? 16 : 0));
  endfunction

  function void status_enable(int port, int start_sym);
    status_run_t run;
    run.cycle = commit_done_cycle;
    run.start_sym = start_sym;
    status_runs[port].push_back(run);
  endfunction

  // Called by the scoreboard after the model has run a block that the engine processed
  function void status_block(int port, int block);
    status_entry_t item;
    item.write = 0;
    item.block = block;
    item.start_sym = sb_start[port];
    item.code = cec_model_loop_command(port);
    item.level = cec_model_rx_level(port);
    status_results[port].push_back(item);
    status_pair(port);
  endfunction

  function void status_pair(int port);
    while (status_writes[port].size() > 0 && status_results[port].size() > 0) begin
      status_entry_t item;
      int seq;
      item = status_results[port].pop_front();
      item.write = status_writes[port].pop_front();
      seq = status_write_seq[port].pop_front();
      check(seq == (item.block & 15), "status-tap", $sformatf(
            "port %0d: loop write of a job with SEQ %0d paired with block %0d", port, seq, item.block));
      status_timeline[port].push_back(item);
    end
  endfunction

  // Feedback-done events of the engine, each matched with the job issued first
  function void status_sync();
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (tap_done[p].size() > 0) begin
        longint done;
        int job;
        done = tap_done[p].pop_front();
        if (status_issued[p].size() == 0) begin
          check(0, "status-tap", $sformatf("port %0d: fbs_done_valid at %0d without an issued job", p, done));
          continue;
        end
        job = status_issued[p].pop_front();
        if (job < 16) begin
          status_writes[p].push_back(done + LOOP_WRITE_LAG);
          status_last_write[p] = done + LOOP_WRITE_LAG;
          status_write_seq[p].push_back(job);
        end
      end
      status_pair(p);
    end
  endfunction

  // Every loop state write up to the cycle has its model result
  function bit status_known(int port, longint last_write);
    return status_writes[port].size() == 0 || status_writes[port][0] > last_write;
  endfunction

  // Applies to the model, in cycle order, every event that a read in first access cycle A sees: strobes of
  // cycle A or earlier, loop state writes of A + 1 or earlier, the stop, whose own strobe and the one before
  // it the interface does not take, and the enables
  function void afe_replay(int port, longint first);
    forever begin
      longint next_key;
      int kind;
      next_key = 64'h7fff_ffff_ffff_ffff;
      kind = -1;
      if (replay_stop[port] < tap_stop[port].size() && tap_stop[port][replay_stop[port]] - 2 < next_key) begin
        next_key = tap_stop[port][replay_stop[port]] - 2;
        kind = 0;
      end
      if (replay_symbol[port] < plant.cycle_log[port].size() &&
          plant.cycle_log[port][replay_symbol[port]] - 1 < next_key) begin
        next_key = plant.cycle_log[port][replay_symbol[port]] - 1;
        kind = 1;
      end
      if (replay_entry[port] < status_timeline[port].size() &&
          status_timeline[port][replay_entry[port]].write - 2 < next_key) begin
        next_key = status_timeline[port][replay_entry[port]].write - 2;
        kind = 2;
      end
      if (replay_run[port] < status_runs[port].size() && status_runs[port][replay_run[port]].cycle - 1 < next_key)
      begin
        next_key = status_runs[port][replay_run[port]].cycle - 1;
        kind = 3;
      end
      if (kind < 0 || next_key >= first) break;
      case (kind)
        0: begin
          cec_model_afe_stop(port);
          replay_stop[port]++;
        end
        1: begin
          if (replay_on[port] && replay_symbol[port] >= replay_start[port])
            cec_model_afe_symbol(port, longint'(replay_symbol[port] - replay_start[port]));
          replay_symbol[port]++;
        end
        2: begin
          cec_model_afe_request(port, longint'(status_timeline[port][replay_entry[port]].block),
                                status_timeline[port][replay_entry[port]].code);
          replay_entry[port]++;
        end
        default: begin
          cec_model_afe_enable(port);
          replay_on[port] = 1;
          replay_start[port] = status_runs[port][replay_run[port]].start_sym;
          replay_run[port]++;
        end
      endcase
    end
  endfunction

  // RX_LEVEL after the last loop state write that a status request sees
  function int level_at(int port, longint last_write);
    int value;
    value = 0;
    foreach (status_timeline[port][i]) begin
      if (status_timeline[port][i].write > last_write) break;
      value = status_timeline[port][i].level;
    end
    return value;
  endfunction

  // Status request of a read, from the tap
  function bit request_of(status_read_t item, output stat_request_t found);
    while (tap_requests.size() > 0 && tap_requests[0].cycle < item.first) void'(tap_requests.pop_front());
    foreach (tap_requests[i]) begin
      if (tap_requests[i].cycle > item.done) break;
      if (tap_requests[i].port == item.port && tap_requests[i].word == item.word / 4) begin
        found = tap_requests[i];
        return 1;
      end
    end
    return 0;
  endfunction

  // Checks the reads whose events are all known, in order. Returns 0 when a read still waits.
  function bit status_evaluate(bit final_pass = 0);
    status_sync();
    while (status_reads.size() > 0) begin
      status_read_t item;
      longint last_write;
      int want;
      item = status_reads[0];
      if (!tap_bound) begin
        check(0, "status-tap", "the status tap is not bound, so no status word can be checked");
        void'(status_reads.pop_front());
        continue;
      end
      if (item.word == WORD_AFE_STATE) begin
        last_write = item.first + 1;
        if (!status_known(item.port, last_write) || vif.cycle <= last_write) begin
          if (!final_pass) return 0;
          check(0, "status-model", $sformatf("port %0d AFE_STATE %s: the model never ran a block the read sees",
                item.port, item.what));
          void'(status_reads.pop_front());
          continue;
        end
        check(item.done == item.first + 4, "afe-state", $sformatf(
              "port %0d AFE_STATE read at %0d %s ended at %0d, four cycles after its first access cycle wanted",
              item.port, item.first, item.what, item.done));
        afe_replay(item.port, item.first);
        want = cec_model_afe_status(item.port);
        afe_meet_count(item);
        status_checked[0]++;
      end else begin
        stat_request_t request;
        if (!request_of(item, request)) begin
          check(0, "status-tap", $sformatf("port %0d RX_LEVEL %s: no status request seen", item.port, item.what));
          void'(status_reads.pop_front());
          continue;
        end
        // The request comes in A + 1, and the read sees the writes of A + 2 or earlier, or of A + 3 or earlier
        // when the scheduler's state read request comes in the same cycle
        check(request.cycle == item.first + 1 && item.done == item.first + 5 + longint'(request.behind), "rx-level",
              $sformatf("port %0d RX_LEVEL read at %0d %s: request at %0d%s, end at %0d", item.port, item.first,
              item.what, request.cycle, request.behind ? " with a state read request" : "", item.done));
        last_write = item.first + 2 + longint'(request.behind);
        if (!status_known(item.port, last_write) || vif.cycle <= last_write) begin
          if (!final_pass) return 0;
          check(0, "status-model", $sformatf("port %0d RX_LEVEL %s: the model never ran a block the read sees",
                item.port, item.what));
          void'(status_reads.pop_front());
          continue;
        end
        want = level_at(item.port, last_write);
        meet_count(item, request);
        status_checked[1]++;
      end
      check(item.value == 32'(want), item.word == WORD_AFE_STATE ? "afe-state" : "rx-level", $sformatf(
            "port %0d %s read at %0d %s: %08x, model %08x", item.port,
            item.word == WORD_AFE_STATE ? "AFE_STATE" : "RX_LEVEL", item.first, item.what, item.value, want));
      void'(status_reads.pop_front());
    end
    return 1;
  endfunction

  // RX_LEVEL reads whose state RAM read came just before or in the cycle of a loop state write of the port
  function void meet_count(status_read_t item, stat_request_t request);
    longint ram_read;
    ram_read = item.first + 2 + longint'(request.behind);
    foreach (status_timeline[item.port][i]) begin
      if (status_timeline[item.port][i].write == ram_read + 1) meet_level[0]++;
      if (status_timeline[item.port][i].write == ram_read) meet_level[1]++;
    end
  endfunction

  // AFE_STATE reads in the cycle before or the cycle of a strobe that carries a command, or whose loop state
  // write of a block with a command came in the cycle after or the cycle after that
  function void afe_meet_count(status_read_t item);
    foreach (status_timeline[item.port][i]) begin
      status_entry_t entry;
      int symbol;
      entry = status_timeline[item.port][i];
      if (entry.code == 0 || entry.write > item.first + 2) continue;
      if (entry.write == item.first + 1) meet_write[1]++;
      if (entry.write == item.first + 2) meet_write[0]++;
      symbol = entry.start_sym + 8 * (entry.block + 2) + 7;
      if (symbol >= plant.cycle_log[item.port].size()) continue;
      if (plant.cycle_log[item.port][symbol] == item.first) meet_strobe[1]++;
      if (plant.cycle_log[item.port][symbol] == item.first + 1) meet_strobe[0]++;
    end
  endfunction

  // A status read whose value the model gives once it has run the blocks the read sees
  task status_read(input int port, input int word, input string what, output bit [31:0] value,
                   input bit lead = 1);
    bit error;
    apb_access(1'b0, status_addr(port, word), 32'h0, value, error, lead);
    check(!error, "apb", $sformatf("PSLVERR on status word 0x%02x of port %0d", word, port));
    status_push(port, word, apb_start_cycle + 1, apb_done_cycle, value, what);
  endtask

  function void status_push(int port, int word, longint first, longint done, bit [31:0] value, string what);
    status_read_t item;
    item.port = port;
    item.word = word;
    item.first = first;
    item.done = done;
    item.value = value;
    item.what = what;
    status_used = 1;
    status_reads.push_back(item);
    void'(status_evaluate());
  endfunction

  // A read whose first access cycle is exactly first, or none when that cycle is too close
  task status_read_at(input int port, input int word, input longint first, input string what,
                      output bit [31:0] value, output bit done);
    done = 0;
    if (vif.cycle > first - 2) return;
    while (vif.cycle < first - 2) @(posedge vif.clk);
    status_read(port, word, what, value, 0);
    done = 1;
    check(apb_start_cycle + 1 == first, "testbench", $sformatf(
          "status read aimed at %0d began its access at %0d", first, apb_start_cycle + 1));
  endtask

  // Tests that read neither word leave the engine's events unchecked
  function void status_finish();
    if (!status_used) return;
    void'(status_evaluate(1));
    $display("status words: %0d AFE_STATE and %0d RX_LEVEL reads checked against the model", status_checked[0],
             status_checked[1]);
  endfunction
