// Unit test of the crossbar issue arbiter, partition queues and return path.
module tb_cb_arb;
  import cb_pkg::*;

`ifdef CB_REDUCED
  localparam cb_cfg_t Cfg = CbCfgReduced;
`else
  localparam cb_cfg_t Cfg = CbCfgFull;
`endif
  localparam int unsigned DefaultWritePct = 30;
  localparam int unsigned Latency = 17;  // front buffer to commit
  localparam int unsigned WatchdogCycles = 1_200_000;
  localparam int unsigned StallLimit = 20_000;  // cycles without progress
  localparam int unsigned Slack = 4;  // enqueue and issue-register delay, in ops
  localparam int unsigned RoundSlots = 16;
  localparam real ShareTolerance = 0.03;

  // CLOCK AND DUT
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  logic           [ NumPorts-1:0]               lreq_valid;
  cb_lreq_t       [ NumPorts-1:0]               lreq;
  line_t          [ NumPorts-1:0]               lreq_data;
  logic           [ NumPorts-1:0]               lreq_ready;
  logic           [ NumPorts-1:0]               rdrsp_valid;
  cb_rdrsp_t      [ NumPorts-1:0]               rdrsp;
  logic           [ NumPorts-1:0]               wrack_valid;
  cb_wrack_t      [ NumPorts-1:0]               wrack;
  cb_part_cfg_t   [ NumParts-1:0]               part_cfg;
  logic           [   ShareW-1:0]               rekey_share;
  logic           [NumSlices-1:0]               issue_valid;
  cb_op_t         [NumSlices-1:0]               issue_op;
  logic           [NumSlices-1:0]               issue_refill;
  logic           [NumSlices-1:0]               credit;
  logic           [NumSlices-1:0]               issue_stop;
  logic           [NumSlices-1:0]               rekey_mode;
  slice_id_t      [ NumPorts-1:0]               lreq_slice;
  logic           [ NumPorts-1:0][NumParts-1:0] lreq_part;
  gen_t           [NumSlices-1:0][NumParts-1:0] part_gen;
  cb_commit_t     [NumSlices-1:0]               commit;
  logic           [NumSlices-1:0][NumParts-1:0] wake;
  cb_inst_offer_t [NumSlices-1:0][NumParts-1:0] inst_offer;
  logic           [NumSlices-1:0][NumParts-1:0] inst_take;
  logic           [NumSlices-1:0]               svc_valid;
  cb_op_t         [NumSlices-1:0]               svc_op;
  logic           [NumSlices-1:0]               svc_take;
  cb_wd_rd_t      [NumSlices-1:0]               wd_rd;
  line_t          [NumSlices-1:0]               wd_rd_data;
  logic           [NumSlices-1:0]               wd_rd_uncorr;
  logic           [NumSlices-1:0]               rsp_rd_valid;
  cb_slc_rdrsp_t  [NumSlices-1:0]               rsp_rd;
  logic           [NumSlices-1:0]               rsp_rd_ready;
  logic           [NumSlices-1:0]               rsp_wr_valid;
  cb_slc_wrack_t  [NumSlices-1:0]               rsp_wr;
  logic           [NumSlices-1:0]               rsp_wr_ready;
  logic           [NumSlices-1:0][NumPorts-1:0] rsp_rd_dest;
  logic           [NumSlices-1:0][NumPorts-1:0] rsp_wr_dest;
  logic           [NumSlices-1:0][NumParts-1:0] stall_full;
  logic           [NumSlices-1:0][          1:0] ecc_corr;  // return queue, ingress queue
  logic           [NumSlices-1:0]               ecc_uncorr;
  cb_err_evt_t    [NumSlices-1:0]               err;

  cb_xbar #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .lreq_valid_i  (lreq_valid),
      .lreq_i        (lreq),
      .lreq_slice_i  (lreq_slice),
      .lreq_part_i   (lreq_part),
      .lreq_data_i   (lreq_data),
      .lreq_ready_o  (lreq_ready),
      .rdrsp_valid_o (rdrsp_valid),
      .rdrsp_o       (rdrsp),
      .wrack_valid_o (wrack_valid),
      .wrack_o       (wrack),
      .part_cfg_i    (part_cfg),
      .rekey_share_i (rekey_share),
      .issue_valid_o (issue_valid),
      .issue_op_o    (issue_op),
      .issue_refill_o(issue_refill),
      .credit_i      (credit),
      .issue_stop_i  (issue_stop),
      .rekey_mode_i  (rekey_mode),
      .part_gen_o    (part_gen),
      .commit_i      (commit),
      .wake_i        (wake),
      .inst_offer_i  (inst_offer),
      .inst_take_o   (inst_take),
      .svc_valid_i   (svc_valid),
      .svc_op_i      (svc_op),
      .svc_take_o    (svc_take),
      .wd_rd_i       (wd_rd),
      .wd_rd_data_o  (wd_rd_data),
      .wd_rd_uncorr_o(wd_rd_uncorr),
      .rsp_rd_valid_i(rsp_rd_valid),
      .rsp_rd_i      (rsp_rd),
      .rsp_rd_ready_o(rsp_rd_ready),
      .rsp_rd_dest_i (rsp_rd_dest),
      .rsp_wr_valid_i(rsp_wr_valid),
      .rsp_wr_i      (rsp_wr),
      .rsp_wr_ready_o(rsp_wr_ready),
      .rsp_wr_dest_i (rsp_wr_dest),
      .stall_full_o  (stall_full),
      .ecc_corr_o    (ecc_corr),
      .ecc_uncorr_o  (ecc_uncorr),
      .err_o         (err)
  );

  // The port hands over the slice and the one-hot partition with the request.
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      lreq_slice[port] = slice_id_t'(hash_slice(lreq[port].line));
      lreq_part[port]  = NumParts'(1) << lreq[port].pid;
    end
  end

  // QUEUE RAM ERRORS
  // One bit of every row of each slice's queue RAM is flipped at once, so each
  // live entry carries exactly one error until its row is written again.
  localparam int unsigned QueueRows = NumParts * 2 ** $clog2(Cfg.PartQueueDepth);

  event flip_queue_bits;
  int   ecc_corr_count;
  int   ecc_uncorr_count;

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_flip_slice
    // The bit is drawn before the flip, because a compound assignment with a
    // random index draws once for the read and once for the write in Verilator.
    always @(flip_queue_bits) begin
      for (int row = 0; row < QueueRows; row++) begin
        int flip_bit;
        flip_bit = $urandom_range(63, 0);
        u_dut.g_slice[slice].u_slice.u_queue_ram.g_model.memory_q[row][flip_bit] ^= 1'b1;
      end
    end
  end

  // Error log reports, as slice and ERR_WHERE
  int          err_slices[$];
  logic [31:0] err_wheres[$];
  err_kind_e   err_kinds [$];

  always @(posedge clk) begin
    if (rst_n) begin
      ecc_corr_count += $countones(ecc_corr);
      ecc_uncorr_count += $countones(ecc_uncorr);
      for (int slice = 0; slice < NumSlices; slice++) begin
        if (err[slice].valid) begin
          if (err[slice].kind != ErrXbar && err[slice].kind != ErrLost) begin
            fail($sformatf("slice %0d reported error kind %0d", slice, err[slice].kind));
          end
          err_kinds.push_back(err[slice].kind);
          err_slices.push_back(slice);
          err_wheres.push_back(err[slice].where);
        end
      end
    end
  end

  // SLICE HASH
  // Written from the specification's description, not taken from the package.
  function automatic int hash_slice(line_addr_t line);
    logic [1:0] hash;
    hash = '0;
    for (int bit_index = 0; bit_index < LineAddrW; bit_index += 2) begin
      hash = hash ^ line[bit_index+:2];
    end
    return int'(hash);
  endfunction

  function automatic line_addr_t make_line(int serial, int slice, bit install);
    line_addr_t line;
    line = '0;
    line[39:8] = serial;
    line[41] = install;
    line[1:0] = 2'(hash_slice(line) ^ slice);
    return line;
  endfunction

  function automatic int serial_of(line_addr_t line);
    return int'(line[39:8]);
  endfunction

  function automatic line_t random_line_data();
    line_t data;
    for (int word = 0; word < DataW / 32; word++) data[word*32+:32] = $urandom;
    return data;
  endfunction

  // PHASE SETTINGS
  // A port sends to one slice or to any, and to a list of partitions.
  int port_slice                     [ NumPorts];  // -1: any slice
  int port_parts                     [ NumPorts]                       [       $];
  int port_rate                      [ NumPorts];  // percent of cycles
  int port_write_pct;
  int ready_pct;  // chance that the slice moves an op out of its front buffer
  bit stop_on;
  int stop_pct;
  int retry_pct;
  int wake_min;
  int wake_max;
  int offer_pct                      [NumSlices]                       [NumParts];
  int svc_pct                        [NumSlices];
  bit sources_on;
  bit rsp_on;
  int forced_retry_slice;
  int forced_retry_part;  // -1: none
  int forced_block_cycles;
  bit wake_through_retry;

  // MODEL STATE
  typedef struct {
    int         serial;
    int         port;
    int         slice;
    int         pid;
    op_kind_e   kind;
    line_addr_t line;
    strb_t      mask;
    rob_tag_t   tag;
    line_t      data;
    int         wslot;     // learned at first issue
    longint     accepted;  // edge of the handshake
  } request_t;

  typedef struct {
    cb_op_t op;
    bit     stale;
    longint due;
  } inflight_t;

  request_t requests[int];
  bit source_busy[NumPorts];
  int next_serial;
  int seq[NumSlices][NumParts][$];  // queue order, learned at issue
  int issue_index[NumSlices][NumParts];
  int uncommitted[NumSlices][NumParts];
  int model_gen[NumSlices][NumParts];
  bit retry_last_edge[NumSlices][NumParts];
  longint blocked_until[NumSlices][NumParts];  // edge after which issue is legal
  bit blocked[NumSlices][NumParts];
  longint wake_at[NumSlices][NumParts];
  inflight_t front[NumSlices][$];  // issued, waiting in the slice's front buffer
  inflight_t pipe[NumSlices][$];
  // issue_stop driven one and two edges ago. An op read at this edge was
  // granted in the cycle that the older one covered.
  bit stop_recent[NumSlices];
  bit stop_older[NumSlices];
  longint refill_cycles[NumSlices];
  bit mode_last[NumSlices];  // rekey_mode in the cycle before the one that ended
  longint mode_cycles[NumSlices];
  cb_op_t expect_take[NumSlices][$];
  bit offer_on[NumSlices][NumParts];
  int wd_check_serial[NumSlices][$];
  int damaged_serial;  // request whose queue word is damaged
  bit damaged_drop;  // its routing part is lost
  int damaged_wslot;
  int damaged_issued;
  int wd_lost_serial;  // request whose write data is lost
  int wd_lost_reads;
  longint wd_check_edge[NumSlices][$];

  // Inputs as the model last drove them
  logic           [ NumPorts-1:0]               lreq_valid_next;
  cb_lreq_t       [ NumPorts-1:0]               lreq_next;
  line_t          [ NumPorts-1:0]               lreq_data_next;
  logic           [NumSlices-1:0]               credit_next;
  logic           [NumSlices-1:0]               issue_stop_next;
  cb_commit_t     [NumSlices-1:0]               commit_next;
  logic           [NumSlices-1:0][NumParts-1:0] wake_next;
  cb_inst_offer_t [NumSlices-1:0][NumParts-1:0] inst_offer_next;
  logic           [NumSlices-1:0]               svc_valid_next;
  cb_op_t         [NumSlices-1:0]               svc_op_next;
  cb_wd_rd_t      [NumSlices-1:0]               wd_rd_next;
  logic           [NumSlices-1:0]               rsp_rd_valid_next;
  cb_slc_rdrsp_t  [NumSlices-1:0]               rsp_rd_next;
  logic           [NumSlices-1:0]               rsp_wr_valid_next;
  cb_slc_wrack_t  [NumSlices-1:0]               rsp_wr_next;

  // Measurements
  longint cycle;
  longint last_progress;
  longint grants[NumSlices][NumParts];
  longint svc_grants[NumSlices];
  longint ready_cycles[NumSlices];
  longint commits;
  longint retries;
  longint squashed;
  longint installs;
  longint full_cycles[NumSlices][NumParts];
  int wait_other[NumSlices][NumParts];
  int wait_all[NumSlices][NumParts];
  int max_other[NumSlices][NumParts];
  int max_all[NumSlices][NumParts];
  int offer_wait[NumSlices][NumParts];  // ops issued since the offer appeared
  int offer_own[NumSlices][NumParts];  // queued ops of the same partition meanwhile
  int max_offer_wait;
  longint min_latency;  // edges from handshake to issue
  longint port_accepts[NumPorts];
  longint enqueue_window;
  longint window_grants[NumParts];
  int errors;
  string first_error;

  // Return path
  typedef struct {
    rob_tag_t   tag;
    logic [1:0] resp;
    line_t      data;
    bit         lost;  // an uncorrectable word: data undefined, OKAY becomes SLVERR
  } rsp_expect_t;

  rsp_expect_t rd_expect   [NumSlices] [NumPorts][$];
  rsp_expect_t wr_expect   [NumSlices] [NumPorts][$];
  longint      rd_returned;
  int          wr_count    [NumSlices];
  longint      wr_returned;
  longint      lost_returned;
  bit          rsp_to_port0;  // every slice answers port 0 on every cycle

  task automatic fail(string message);
    if (errors == 0) first_error = message;
    errors++;
    $display("ERROR @%0d: %s", cycle, message);
  endtask

  function automatic int quantum(int part);
    return (part_cfg[part].weight == 0) ? 1 : int'(part_cfg[part].weight);
  endfunction

  function automatic int others_sum(int part);
    int sum;
    sum = 0;
    for (int other = 0; other < NumParts; other++) begin
      if (other != part) sum += quantum(other);
    end
    return sum;
  endfunction

  function automatic int slot_bound(int part);
    int share;
    share = int'(rekey_share);
    if (share >= RoundSlots) return 1 << 30;
    return ((others_sum(
        part
    ) + 1 + 2 * share) * RoundSlots + RoundSlots - share - 1) / (RoundSlots - share);
  endfunction

  function automatic bit is_queued(op_kind_e kind);
    return (kind == OpRead) || (kind == OpWrite) || (kind == OpStash);
  endfunction

  function automatic bit waiting(int slice, int part);
    if (offer_on[slice][part]) return 1'b1;
    if (blocked[slice][part] || (cycle <= blocked_until[slice][part])) return 1'b0;
    return (uncommitted[slice][part] - issue_index[slice][part]) > 0;
  endfunction

  task automatic clear_model();
    requests.delete();
    next_serial = 1;
    for (int port = 0; port < NumPorts; port++) source_busy[port] = 1'b0;
    for (int slice = 0; slice < NumSlices; slice++) begin
      front[slice].delete();
      stop_recent[slice] = 1'b0;
      stop_older[slice] = 1'b0;
      refill_cycles[slice] = 0;
      mode_cycles[slice] = 0;
      pipe[slice].delete();
      expect_take[slice].delete();
      wd_check_serial[slice].delete();
      wd_check_edge[slice].delete();
      svc_grants[slice]   = 0;
      ready_cycles[slice] = 0;
      for (int part = 0; part < NumParts; part++) begin
        seq[slice][part].delete();
        issue_index[slice][part]     = 0;
        uncommitted[slice][part]     = 0;
        model_gen[slice][part]       = 0;
        retry_last_edge[slice][part] = 1'b0;
        blocked_until[slice][part]   = 0;
        blocked[slice][part]         = 1'b0;
        wake_at[slice][part]         = 0;
        offer_on[slice][part]        = 1'b0;
        grants[slice][part]          = 0;
        full_cycles[slice][part]     = 0;
        wait_other[slice][part]      = 0;
        wait_all[slice][part]        = 0;
        max_other[slice][part]       = 0;
        max_all[slice][part]         = 0;
        offer_wait[slice][part]      = 0;
        offer_own[slice][part]       = 0;
      end
      for (int port = 0; port < NumPorts; port++) begin
        rd_expect[slice][port].delete();
        wr_expect[slice][port].delete();
      end
    end
    for (int part = 0; part < NumParts; part++) window_grants[part] = 0;
    max_offer_wait = 0;
    min_latency    = 1 << 30;
    for (int port = 0; port < NumPorts; port++) port_accepts[port] = 0;
    commits        = 0;
    retries        = 0;
    squashed       = 0;
    installs       = 0;
    rd_returned    = 0;
    wr_returned    = 0;
    lost_returned  = 0;
    last_progress  = cycle;
    enqueue_window = 0;
  endtask

  task automatic default_settings();
    for (int port = 0; port < NumPorts; port++) begin
      port_slice[port] = -1;
      port_parts[port].delete();
      port_rate[port] = 0;
    end
    for (int slice = 0; slice < NumSlices; slice++) begin
      svc_pct[slice] = 0;
      for (int part = 0; part < NumParts; part++) offer_pct[slice][part] = 0;
    end
    if (!$value$plusargs("write_pct=%d", port_write_pct)) port_write_pct = DefaultWritePct;
    ready_pct           = 100;
    stop_on             = 1'b0;
    stop_pct            = 0;
    rekey_mode          = '0;
    retry_pct           = 0;
    wake_min            = 1;
    wake_max            = 1;
    sources_on          = 1'b0;
    rsp_on              = 1'b0;
    rsp_to_port0        = 1'b0;
    damaged_serial      = 0;
    damaged_drop        = 1'b0;
    damaged_issued      = 0;
    wd_lost_serial      = 0;
    forced_retry_part   = -1;
    forced_retry_slice  = 0;
    forced_block_cycles = 0;
    wake_through_retry  = 1'b0;
    rekey_share         = ShareW'(2);
    for (int part = 0; part < NumParts; part++) begin
      part_cfg[part]        = '0;
      part_cfg[part].weight = '0;
    end
  endtask

  // PER-CYCLE MODEL
  // Inputs are driven with nonblocking assignments, so every output read here
  // is the value the design saw in the cycle that ends at this edge.
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      last_progress <= cycle;
    end else begin
      model_edge();
    end
  end

  task automatic model_edge();
    check_inputs();
    load_inputs();

    // generations: a retry driven at the last edge is seen by the design at this one
    for (int slice = 0; slice < NumSlices; slice++) begin
      for (int part = 0; part < NumParts; part++) begin
        int expected_gen;
        expected_gen = model_gen[slice][part] - (retry_last_edge[slice][part] ? 1 : 0);
        if (part_gen[slice][part] != gen_t'(expected_gen)) begin
          fail($sformatf(
               "slice %0d part %0d generation %0d, model %0d",
               slice,
               part,
               part_gen[slice][part],
               gen_t'(expected_gen)
               ));
        end
        retry_last_edge[slice][part] = 1'b0;
      end
    end

    accept_requests();
    check_full();
    accept_issues();
    accept_takes();
    check_write_data();
    commit_stage();
    drive_wakes();
    drive_offers();
    drive_sources();
    drive_front();
    return_path();
    apply_inputs();

    if (cycle - last_progress > StallLimit) begin
      fail($sformatf("no progress for %0d cycles", StallLimit));
      last_progress = cycle;
    end
  endtask

  // DRIVEN INPUTS
  // The tasks of an edge write the _next copies with blocking assignments, and
  // every input then takes its whole value in one nonblocking assignment. A
  // nonblocking write to a part of a signal that another process also drives
  // keeps a single pending update in the Verilator model, so in a loop that it
  // leaves rolled only the last turn's write would reach the design.
  task automatic load_inputs();
    lreq_valid_next   = lreq_valid;
    lreq_next         = lreq;
    lreq_data_next    = lreq_data;
    credit_next       = credit;
    issue_stop_next   = issue_stop;
    commit_next       = commit;
    wake_next         = wake;
    inst_offer_next   = inst_offer;
    svc_valid_next    = svc_valid;
    svc_op_next       = svc_op;
    wd_rd_next        = wd_rd;
    rsp_rd_valid_next = rsp_rd_valid;
    rsp_rd_next       = rsp_rd;
    rsp_wr_valid_next = rsp_wr_valid;
    rsp_wr_next       = rsp_wr;
  endtask

  task automatic apply_inputs();
    lreq_valid   <= lreq_valid_next;
    lreq         <= lreq_next;
    lreq_data    <= lreq_data_next;
    credit       <= credit_next;
    issue_stop   <= issue_stop_next;
    commit       <= commit_next;
    wake         <= wake_next;
    inst_offer   <= inst_offer_next;
    svc_valid    <= svc_valid_next;
    svc_op       <= svc_op_next;
    wd_rd        <= wd_rd_next;
    rsp_rd_valid <= rsp_rd_valid_next;
    rsp_rd       <= rsp_rd_next;
    rsp_wr_valid <= rsp_wr_valid_next;
    rsp_wr       <= rsp_wr_next;
  endtask

  // An input that no longer holds what the model drove at the last edge was
  // written elsewhere, or its update was lost.
  task automatic check_inputs();
    string changed[$];
    if (lreq_valid !== lreq_valid_next) changed.push_back("lreq_valid");
    if (lreq !== lreq_next) changed.push_back("lreq");
    if (lreq_data !== lreq_data_next) changed.push_back("lreq_data");
    if (credit !== credit_next) changed.push_back("credit");
    if (issue_stop !== issue_stop_next) changed.push_back("issue_stop");
    if (commit !== commit_next) changed.push_back("commit");
    if (wake !== wake_next) changed.push_back("wake");
    if (inst_offer !== inst_offer_next) changed.push_back("inst_offer");
    if (svc_valid !== svc_valid_next) changed.push_back("svc_valid");
    if (svc_op !== svc_op_next) changed.push_back("svc_op");
    if (wd_rd !== wd_rd_next) changed.push_back("wd_rd");
    if (rsp_rd_valid !== rsp_rd_valid_next) changed.push_back("rsp_rd_valid");
    if (rsp_rd !== rsp_rd_next) changed.push_back("rsp_rd");
    if (rsp_wr_valid !== rsp_wr_valid_next) changed.push_back("rsp_wr_valid");
    if (rsp_wr !== rsp_wr_next) changed.push_back("rsp_wr");
    foreach (changed[index]) begin
      fail($sformatf("input %s differs from the value driven at the last edge", changed[index]));
    end
  endtask

  // A full queue with a request waiting needs one more than a queue of
  // accepted requests, counting one accepted in this cycle. Without an ingress
  // FIFO the waiting request is still at its port, unaccepted. A commit
  // reaches the design one edge after the model counts it, hence one request
  // of tolerance.
  task automatic check_full();
    for (int slice = 0; slice < NumSlices; slice++) begin
      for (int part = 0; part < NumParts; part++) begin
        if (stall_full[slice][part]) begin
          int held;
          held = uncommitted[slice][part];
          for (int port = 0; port < NumPorts; port++) begin
            if (lreq_valid[port] && !lreq_ready[port] && requests[serial_of(
                    lreq[port].line
                )].slice == slice && requests[serial_of(
                    lreq[port].line
                )].pid == part) begin
              held++;
            end
          end
          full_cycles[slice][part]++;
          if (held < int'(Cfg.PartQueueDepth)) begin
            fail($sformatf("slice %0d part %0d reported full with %0d requests", slice, part, held
                 ));
          end
        end
      end
    end
  endtask

  // UPSTREAM REQUESTS
  task automatic accept_requests();
    for (int port = 0; port < NumPorts; port++) begin
      if (lreq_valid[port] && lreq_ready[port]) begin
        request_t request;
        request = requests[serial_of(lreq[port].line)];
        requests[serial_of(lreq[port].line)].accepted = cycle;
        uncommitted[request.slice][request.pid]++;
        port_accepts[port]++;
        source_busy[port] = 1'b0;
        last_progress = cycle;
      end
    end
  endtask

  task automatic drive_sources();
    for (int port = 0; port < NumPorts; port++) begin
      if (!source_busy[port] && sources_on && port_parts[port].size() != 0 && ($urandom_range(
              99
          ) < port_rate[port])) begin
        request_t request;
        int pick;
        pick           = $urandom_range(port_parts[port].size() - 1);
        request.serial = next_serial++;
        request.port   = port;
        request.slice  = (port_slice[port] < 0) ? $urandom_range(NumSlices - 1) : port_slice[port];
        request.pid    = port_parts[port][pick];
        request.line   = make_line(request.serial, request.slice, 1'b0);
        request.tag    = rob_tag_t'(request.serial);
        request.wslot  = -1;
        request.data   = random_line_data();
        request.mask   = '0;
        if ($urandom_range(99) < port_write_pct) begin
          request.kind = ($urandom_range(3) == 0) ? OpStash : OpWrite;
          request.mask = {$urandom, $urandom};
          if ($urandom_range(1)) request.mask = '1;
        end else begin
          request.kind = OpRead;
        end
        requests[request.serial] = request;
        source_busy[port]        = 1'b1;
        lreq_valid_next[port] = 1'b1;
        lreq_next[port].write = (request.kind != OpRead);
        lreq_next[port].stash = (request.kind == OpStash);
        lreq_next[port].pid   = pid_t'(request.pid);
        lreq_next[port].line  = request.line;
        lreq_next[port].mask  = request.mask;
        lreq_next[port].tag   = request.tag;
        lreq_data_next[port]  = request.data;
      end else if (!source_busy[port]) begin
        lreq_valid_next[port] = 1'b0;
        lreq_data_next[port]  = random_line_data();
      end
    end
  endtask

  // ISSUE
  task automatic accept_issues();
    for (int slice = 0; slice < NumSlices; slice++) begin
      // The refill flag read here belongs to the grant cycle before.
      if (mode_last[slice]) begin
        mode_cycles[slice]++;
        if (issue_refill[slice]) refill_cycles[slice]++;
      end else if (issue_refill[slice]) begin
        fail($sformatf("slice %0d marked a refill cycle outside rekey mode", slice));
      end
      if (issue_valid[slice] && stop_older[slice]) begin
        fail($sformatf("slice %0d issued after a cycle with issue_stop", slice));
      end
      if (issue_valid[slice] && issue_refill[slice] && !(issue_op[slice].kind inside
          {OpWalk, OpReloc, OpMaintLine, OpInstall})) begin
        fail($sformatf("slice %0d issued kind %0d in a refill cycle", slice, issue_op[slice].kind));
      end
      if (issue_valid[slice] && !issue_refill[slice] && mode_last[slice] &&
          (issue_op[slice].kind inside {OpWalk, OpReloc})) begin
        fail($sformatf("slice %0d issued a rekey op outside the refill cycles", slice));
      end
      mode_last[slice] = rekey_mode[slice];
      if (issue_valid[slice]) begin
        cb_op_t    op;
        inflight_t entry;
        int        owner;
        op            = issue_op[slice];
        entry.op      = op;
        entry.stale   = 1'b0;
        entry.due     = cycle + Latency;
        owner         = -1;
        last_progress = cycle;

        if (op.refuse || op.drop) begin
          cb_op_t restored;
          check_damaged_issue(slice, op, restored);
          entry.op.line = restored.line;
          op = restored;
        end

        if (is_queued(op.kind)) begin
          bit stale;
          owner = int'(op.pid);
          check_queued_issue(slice, op, stale);
          entry.stale = stale;
        end else begin
          if (expect_take[slice].size() == 0) begin
            fail($sformatf("slice %0d issued kind %0d that was never taken", slice, op.kind));
          end else if (op != expect_take[slice][0]) begin
            fail($sformatf("slice %0d issued op differs from the taken offer", slice));
          end else begin
            void'(expect_take[slice].pop_front());
          end
          if (op.kind == OpInstall) begin
            owner = int'(op.pid);
            installs++;
          end else begin
            svc_grants[slice]++;
          end
        end

        if (owner >= 0 && !entry.stale) begin
          grants[slice][owner]++;
          if (slice == 0) window_grants[owner]++;
        end
        update_waits(slice, owner, entry.stale);
        for (int part = 0; part < NumParts; part++) begin
          if (offer_on[slice][part]) begin
            offer_wait[slice][part]++;
            if (part == owner && is_queued(op.kind) && !entry.stale) offer_own[slice][part]++;
          end
        end
        front[slice].push_back(entry);
        if (front[slice].size() > int'(Cfg.FrontBufDepth)) begin
          fail($sformatf("slice %0d issued %0d ops beyond its credits", slice,
                         front[slice].size() - int'(Cfg.FrontBufDepth)));
        end
      end
    end
  endtask

  // A refused request keeps its requester and write slot, and a dropped one
  // only its partition and line. The test names the one request it damaged.
  task automatic check_damaged_issue(int slice, cb_op_t op, output cb_op_t restored);
    request_t request;
    restored = op;
    if (damaged_serial == 0 || !requests.exists(damaged_serial)) begin
      fail($sformatf("slice %0d issued a %s op with no damaged request", slice,
                     op.refuse ? "refused" : "dropped"));
      return;
    end
    request = requests[damaged_serial];
    damaged_issued++;
    if (op.refuse && op.drop) fail("op both refused and dropped");
    if (op.drop != damaged_drop) fail($sformatf("request %0d refused or dropped wrongly",
                                                damaged_serial));
    if (op.drop) begin
      if (op.kind != OpRead || op.line != request.line || op.mask != '0 || op.port != '0 ||
          op.tag != '0 || op.wslot != '0) begin
        fail($sformatf("dropped request %0d issued with wrong fields", damaged_serial));
      end
    end else begin
      if (op.kind != ((request.kind == OpRead) ? OpRead : OpWrite) || op.mask != '0 ||
          int'(op.port) != request.port || op.tag != request.tag ||
          (request.kind != OpRead && int'(op.wslot) != damaged_wslot)) begin
        fail($sformatf("refused request %0d issued with wrong fields", damaged_serial));
      end
    end
    restored.kind  = request.kind;
    restored.line  = request.line;
    restored.mask  = request.mask;
    restored.port  = port_id_t'(request.port);
    restored.tag   = request.tag;
    restored.wslot = wslot_t'(damaged_wslot);
  endtask

  task automatic check_queued_issue(int slice, cb_op_t op, output bit stale);
    int       serial;
    int       part;
    request_t request;
    serial = serial_of(op.line);
    part   = int'(op.pid);
    stale  = 1'b0;
    if (!requests.exists(serial)) begin
      fail($sformatf("slice %0d issued unknown or committed request %0d", slice, serial));
      return;
    end
    request = requests[serial];
    if (request.slice != slice || request.pid != part || request.kind != op.kind ||
        request.line != op.line || request.port != int'(op.port) || request.tag != op.tag ||
        (request.kind != OpRead && request.mask != op.mask)) begin
      fail($sformatf("slice %0d request %0d issued with wrong fields", slice, serial));
    end
    if (request.wslot >= 0 && request.wslot != int'(op.wslot)) begin
      fail($sformatf("request %0d changed write slot", serial));
    end
    requests[serial].wslot = int'(op.wslot);

    // A stale generation marks an op picked before its partition's retry.
    if (op.gen != gen_t'(model_gen[slice][part])) begin
      stale = 1'b1;
      return;
    end
    if (blocked[slice][part] || cycle <= blocked_until[slice][part]) begin
      fail($sformatf("slice %0d part %0d issued request %0d while blocked", slice, part, serial));
    end
    if (issue_index[slice][part] < seq[slice][part].size()) begin
      if (seq[slice][part][issue_index[slice][part]] != serial) begin
        fail($sformatf(
             "slice %0d part %0d issued %0d, expected %0d after rewind",
             slice,
             part,
             serial,
             seq[slice][part][issue_index[slice][part]]
             ));
      end
    end else begin
      // Requests of one port and partition leave in the order they arrived.
      for (int index = 0; index < seq[slice][part].size(); index++) begin
        int older;
        older = seq[slice][part][index];
        if (older == serial) begin
          fail($sformatf("request %0d issued twice", serial));
        end else if (requests[older].port == request.port && older > serial) begin
          fail($sformatf("request %0d passed older %0d of the same port", serial, older));
        end
      end
      seq[slice][part].push_back(serial);
      if (cycle - request.accepted < min_latency) min_latency = cycle - request.accepted;
    end
    issue_index[slice][part]++;
  endtask

  task automatic update_waits(int slice, int owner, bit stale);
    for (int part = 0; part < NumParts; part++) begin
      if (part == owner && !stale) begin
        if (wait_other[slice][part] > max_other[slice][part]) begin
          max_other[slice][part] = wait_other[slice][part];
        end
        if (wait_all[slice][part] > max_all[slice][part]) begin
          max_all[slice][part] = wait_all[slice][part];
        end
        wait_other[slice][part] = 0;
        wait_all[slice][part]   = 0;
      end else if (waiting(slice, part)) begin
        wait_all[slice][part]++;
        if (owner >= 0) wait_other[slice][part]++;
      end else begin
        wait_other[slice][part] = 0;
        wait_all[slice][part]   = 0;
      end
    end
  endtask

  // OFFERS
  task automatic accept_takes();
    for (int slice = 0; slice < NumSlices; slice++) begin
      if ($countones({svc_take[slice], inst_take[slice]}) > 1) begin
        fail($sformatf("slice %0d took two offers in one cycle", slice));
      end
      for (int part = 0; part < NumParts; part++) begin
        if (inst_take[slice][part]) begin
          cb_op_t op;
          if (!inst_offer[slice][part].valid) fail("install taken without an offer");
          op          = '0;
          op.kind     = OpInstall;
          op.pid      = pid_t'(part);
          op.line     = inst_offer[slice][part].line;
          op.mshr     = inst_offer[slice][part].mshr;
          op.dline    = inst_offer[slice][part].dline;
          op.tie      = inst_offer[slice][part].tie;
          op.dirty    = inst_offer[slice][part].dirty;
          op.wb_valid = 1'b1;
          op.wb       = inst_offer[slice][part].wb;
          expect_take[slice].push_back(op);
          offer_on[slice][part] = 1'b0;

          // The op already in the issue register may be one of the partition's
          // own queued requests, so one is allowed ahead of the install.
          if (offer_own[slice][part] > 1) begin
            fail($sformatf(
                 "slice %0d part %0d issued %0d queued ops ahead of its install",
                 slice,
                 part,
                 offer_own[slice][part]
                 ));
          end
          if (offer_wait[slice][part] > slot_bound(part) + Slack) begin
            fail($sformatf(
                 "slice %0d part %0d install waited %0d ops, bound %0d",
                 slice,
                 part,
                 offer_wait[slice][part],
                 slot_bound(
                     part
                 )
                 ));
          end
          if (offer_wait[slice][part] > max_offer_wait) max_offer_wait = offer_wait[slice][part];
        end
      end
      if (svc_take[slice]) begin
        if (!svc_valid[slice]) fail("service op taken without an offer");
        expect_take[slice].push_back(svc_op[slice]);
      end
    end
  endtask

  task automatic drive_offers();
    for (int slice = 0; slice < NumSlices; slice++) begin
      for (int part = 0; part < NumParts; part++) begin
        if (!offer_on[slice][part] && $urandom_range(99) < offer_pct[slice][part]) begin
          cb_inst_offer_t offer;
          offer.valid = 1'b1;
          offer.line  = make_line(next_serial++, slice, 1'b1);
          offer.mshr  = mshr_id_t'($urandom);
          offer.dline = line_idx_t'($urandom);
          offer.tie   = 1'($urandom);
          offer.dirty = 1'($urandom);
          offer.wb    = wb_id_t'($urandom);
          offer_on[slice][part]   = 1'b1;
          offer_wait[slice][part] = 0;
          offer_own[slice][part]  = 0;
          inst_offer_next[slice][part] = offer;
        end else if (!offer_on[slice][part]) begin
          inst_offer_next[slice][part] = '0;
        end
      end

      if (svc_take[slice] || !svc_valid[slice]) begin
        if ($urandom_range(99) < svc_pct[slice]) begin
          cb_op_t op;
          op       = '0;
          case ($urandom_range(2))
            0:       op.kind = OpWalk;
            1:       op.kind = OpMaintLine;
            default: op.kind = OpMaintAddr;
          endcase
          op.line  = make_line(next_serial++, slice, 1'b1);
          op.dline = line_idx_t'($urandom);
          svc_valid_next[slice] = 1'b1;
          svc_op_next[slice]    = op;
        end else begin
          svc_valid_next[slice] = 1'b0;
        end
      end
    end
  endtask

  // COMMIT STAGE MODEL
  task automatic commit_stage();
    for (int slice = 0; slice < NumSlices; slice++) begin
      cb_commit_t message;
      message = '0;

      // write-data read two edges ahead of commit
      wd_rd_next[slice] = '0;
      for (int index = 0; index < 3 && index < pipe[slice].size(); index++) begin
        if (pipe[slice][index].due == cycle + 2) drive_wd_read(slice, pipe[slice][index].op);
      end

      if (pipe[slice].size() > 0 && pipe[slice][0].due <= cycle) begin
        inflight_t entry;
        entry = pipe[slice].pop_front();
        if (is_queued(entry.op.kind)) begin
          int part;
          int serial;
          part   = int'(entry.op.pid);
          serial = serial_of(entry.op.line);
          if (entry.op.gen != gen_t'(model_gen[slice][part])) begin
            squashed++;
          end else begin
            bit do_retry;
            do_retry = ($urandom_range(99) < retry_pct);
            if (forced_retry_part == part && forced_retry_slice == slice) begin
              do_retry = 1'b1;
              forced_retry_part = -1;
            end
            if (seq[slice][part].size() == 0 || seq[slice][part][0] != serial) begin
              fail($sformatf(
                   "slice %0d part %0d reached commit with %0d out of order", slice, part, serial));
            end
            message.valid = 1'b1;
            message.pid   = pid_t'(part);
            message.retry = do_retry;
            message.cause = do_retry ? RetryQuota : RetryNone;
            if (do_retry) begin
              retries++;
              issue_index[slice][part] = 0;
              model_gen[slice][part]++;
              retry_last_edge[slice][part] = 1'b1;
              blocked[slice][part] = 1'b1;
              if (forced_block_cycles > 0) begin
                wake_at[slice][part] = cycle + forced_block_cycles;
                forced_block_cycles  = 0;
              end else begin
                wake_at[slice][part] = cycle + $urandom_range(wake_max, wake_min);
              end
              if (!wake_through_retry) wake_next[slice][part] = 1'b0;
            end else begin
              void'(seq[slice][part].pop_front());
              issue_index[slice][part]--;
              uncommitted[slice][part]--;
              requests.delete(serial);
              commits++;
              last_progress = cycle;
            end
          end
        end
      end
      commit_next[slice] = message;
    end
  endtask

  task automatic drive_wd_read(int slice, cb_op_t op);
    if (is_queued(op.kind) && op.kind != OpRead) begin
      cb_wd_rd_t read;
      read.valid = 1'b1;
      read.port  = op.port;
      read.slot  = op.wslot;
      wd_rd_next[slice] = read;
      wd_check_serial[slice].push_back(serial_of(op.line));
      wd_check_edge[slice].push_back(cycle + 2);
    end
  endtask

  // Bytes outside the mask come back as zeros.
  function automatic line_t written_bytes(request_t request);
    line_t data;
    for (int lane = 0; lane < StrbW; lane++) begin
      data[8*lane+:8] = request.mask[lane] ? request.data[8*lane+:8] : 8'h00;
    end
    return data;
  endfunction

  task automatic check_write_data();
    for (int slice = 0; slice < NumSlices; slice++) begin
      if (wd_check_edge[slice].size() > 0 && wd_check_edge[slice][0] == cycle) begin
        int serial;
        serial = wd_check_serial[slice].pop_front();
        void'(wd_check_edge[slice].pop_front());
        if (!requests.exists(serial)) begin
          fail($sformatf("write data read for committed request %0d", serial));
        end else if (serial == wd_lost_serial) begin
          if (!wd_rd_uncorr[slice]) begin
            fail($sformatf("slice %0d write data of request %0d not flagged", slice, serial));
          end
          wd_lost_reads++;
        end else if (wd_rd_uncorr[slice]) begin
          fail($sformatf("slice %0d write data of request %0d flagged lost", slice, serial));
        end else if (wd_rd_data[slice] != written_bytes(requests[serial])) begin
          fail($sformatf("slice %0d write data of request %0d differs", slice, serial));
        end
      end
    end
  endtask

  // WAKE
  // The design must ignore a wake in the retry cycle itself, so some retries
  // keep wake high through that cycle and drop it one cycle later.
  task automatic drive_wakes();
    for (int slice = 0; slice < NumSlices; slice++) begin
      for (int part = 0; part < NumParts; part++) begin
        if (blocked[slice][part]) begin
          if (cycle >= wake_at[slice][part]) begin
            wake_next[slice][part] = 1'b1;
            blocked[slice][part] = 1'b0;
            blocked_until[slice][part] = cycle + 2;
          end else if (wake_through_retry && !retry_last_edge[slice][part]) begin
            wake_next[slice][part] = 1'b0;
          end
        end
      end
    end
  endtask

  // The slice's front buffer passes ops on at the chosen rate, and returns a
  // credit for each from a register.
  task automatic drive_front();
    for (int slice = 0; slice < NumSlices; slice++) begin
      bit stop;
      if (front[slice].size() > 0 && $urandom_range(99) < ready_pct) begin
        inflight_t entry;
        entry     = front[slice].pop_front();
        entry.due = cycle + Latency;
        pipe[slice].push_back(entry);
        ready_cycles[slice]++;
        credit_next[slice] = 1'b1;
      end else begin
        credit_next[slice] = 1'b0;
      end
      stop = stop_on || ($urandom_range(99) < stop_pct);
      stop_older[slice]  = stop_recent[slice];
      stop_recent[slice] = stop;
      issue_stop_next[slice] = stop;
    end
  endtask

  // RETURN PATH
  // The model slice names exactly the queue it pushes to, from its registers.
  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_dest
    assign rsp_rd_dest[slice] = rsp_rd_valid[slice] ? NumPorts'(1) << rsp_rd[slice].port : '0;
    assign rsp_wr_dest[slice] = rsp_wr_valid[slice] ? NumPorts'(1) << rsp_wr[slice].port : '0;
  end

  task automatic return_path();
    for (int port = 0; port < NumPorts; port++) begin
      if (rdrsp_valid[port])
        match_response(port, 1'b1, rdrsp[port].tag, rdrsp[port].resp, rdrsp[port].data);
      if (wrack_valid[port]) match_response(port, 1'b0, wrack[port].tag, wrack[port].resp, '0);
    end

    for (int slice = 0; slice < NumSlices; slice++) begin
      // A response is taken whenever it is presented, and is presented only in
      // a cycle after one with ready.
      if (rsp_rd_valid[slice]) begin
        rsp_expect_t expect_entry;
        expect_entry.tag  = rsp_rd[slice].tag;
        expect_entry.resp = rsp_rd[slice].resp;
        expect_entry.data = rsp_rd[slice].data;
        expect_entry.lost = 1'b0;
        rd_expect[slice][rsp_rd[slice].port].push_back(expect_entry);
      end
      if (rsp_wr_valid[slice]) begin
        rsp_expect_t expect_entry;
        expect_entry.tag  = rsp_wr[slice].tag;
        expect_entry.resp = rsp_wr[slice].resp;
        expect_entry.data = '0;
        expect_entry.lost = 1'b0;
        wr_expect[slice][rsp_wr[slice].port].push_back(expect_entry);
      end

      begin
        if (rsp_rd_ready[slice] && rsp_on && ($urandom_range(99) < 70 || rsp_to_port0)) begin
          cb_slc_rdrsp_t response;
          response.port = port_id_t'($urandom_range((rsp_skew_port() || rsp_to_port0) ? 0 :
                                                    NumPorts - 1));
          response.tag  = rob_tag_t'($urandom);
          response.resp = 2'($urandom);
          response.data = random_line_data();
          rsp_rd_valid_next[slice] = 1'b1;
          rsp_rd_next[slice]       = response;
        end else begin
          rsp_rd_valid_next[slice] = 1'b0;
        end
      end
      begin
        if (rsp_wr_ready[slice] && rsp_on && $urandom_range(99) < 70) begin
          cb_slc_wrack_t response;
          response.port = port_id_t'($urandom_range(rsp_skew_port() ? 0 : NumPorts - 1));
          response.tag  = rob_tag_t'({2'(slice), 4'(wr_count[slice])});
          wr_count[slice]++;
          response.resp = 2'($urandom);
          rsp_wr_valid_next[slice] = 1'b1;
          rsp_wr_next[slice]       = response;
        end else begin
          rsp_wr_valid_next[slice] = 1'b0;
        end
      end
    end
  endtask

  // Half the time every slice aims at port 0, which fills its queues.
  function automatic bit rsp_skew_port();
    return (cycle / 2000) % 2 == 1;
  endfunction

  task automatic match_response(int port, bit read, rob_tag_t tag, logic [1:0] resp, line_t data);
    for (int slice = 0; slice < NumSlices; slice++) begin
      if (read && rd_expect[slice][port].size() > 0 && rd_expect[slice][port][0].lost &&
          rd_expect[slice][port][0].tag == tag &&
          resp == (rd_expect[slice][port][0].resp[1] ? rd_expect[slice][port][0].resp : RespSlvErr)) begin
        void'(rd_expect[slice][port].pop_front());
        rd_returned++;
        lost_returned++;
        return;
      end
      if (read && rd_expect[slice][port].size() > 0 && !rd_expect[slice][port][0].lost &&
          rd_expect[slice][port][0].tag == tag && rd_expect[slice][port][0].resp == resp &&
          rd_expect[slice][port][0].data == data) begin
        void'(rd_expect[slice][port].pop_front());
        rd_returned++;
        return;
      end
      if (!read && wr_expect[slice][port].size() > 0 && wr_expect[slice][port][0].tag == tag &&
          wr_expect[slice][port][0].resp == resp) begin
        void'(wr_expect[slice][port].pop_front());
        wr_returned++;
        return;
      end
    end
    fail($sformatf(
         "port %0d got a %s response that heads no slice queue", port, read ? "read" : "write"));
  endtask

  // PHASE CONTROL
  task automatic zero_inputs();
    lreq_valid   <= '0;
    lreq         <= '0;
    lreq_data    <= '0;
    credit       <= '0;
    issue_stop   <= '0;
    rekey_mode   <= '0;
    commit       <= '0;
    wake         <= '0;
    inst_offer   <= '0;
    svc_valid    <= '0;
    svc_op       <= '0;
    wd_rd        <= '0;
    rsp_rd_valid <= '0;
    rsp_rd       <= '0;
    rsp_wr_valid <= '0;
    rsp_wr       <= '0;
  endtask

  // The model may still drive at the edge that starts reset, so inputs are
  // cleared again one edge later, early enough to be settled when reset ends.
  // Sources already on present a request in the first cycle after reset.
  task automatic reset_dut(int cycles);
    rst_n <= 1'b0;
    zero_inputs();
    @(posedge clk);
    zero_inputs();
    repeat (cycles - 1) @(posedge clk);
    clear_model();
    rst_n <= 1'b1;
    load_inputs();
    if (sources_on) drive_sources();
    apply_inputs();
    @(posedge clk);
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    sources_on = 1'b0;
    rsp_on     = 1'b0;
    retry_pct  = 0;
    for (int slice = 0; slice < NumSlices; slice++) begin
      svc_pct[slice] = 0;
      for (int part = 0; part < NumParts; part++) offer_pct[slice][part] = 0;
    end
    for (int wait_cycles = 0; wait_cycles < 20_000; wait_cycles++) begin
      @(posedge clk);
      if (outstanding() == 0) return;
    end
    fail($sformatf("%0d requests or responses never completed", outstanding()));
  endtask

  function automatic int outstanding();
    int count;
    count = requests.size();
    for (int slice = 0; slice < NumSlices; slice++) begin
      count += front[slice].size() + pipe[slice].size() + expect_take[slice].size();
      for (int port = 0; port < NumPorts; port++) begin
        count += rd_expect[slice][port].size() + wr_expect[slice][port].size();
      end
      for (int part = 0; part < NumParts; part++) count += offer_on[slice][part];
    end
    return count;
  endfunction

  task automatic check_bounds(string phase, int slice, int first_part, int last_part);
    for (int part = first_part; part <= last_part; part++) begin
      $display(
          "%s: slice %0d part %0d waited %0d others' partition ops (bound %0d), %0d ops (bound %0d)",
          phase, slice, part, max_other[slice][part], others_sum(part), max_all[slice][part],
          slot_bound(part));
      if (max_other[slice][part] > others_sum(part) + Slack) begin
        fail($sformatf(
             "%s: part %0d waited %0d partition ops, bound %0d",
             phase,
             part,
             max_other[slice][part],
             others_sum(
                 part
             )
             ));
      end
      if (max_all[slice][part] > slot_bound(part) + Slack) begin
        fail($sformatf(
             "%s: part %0d waited %0d slots, bound %0d",
             phase,
             part,
             max_all[slice][part],
             slot_bound(
                 part
             )
             ));
      end
    end
  endtask

  task automatic check_shares(string phase, longint counts[NumParts], int parts[$], real scale);
    longint total;
    int     weight_sum;
    total      = 0;
    weight_sum = 0;
    foreach (parts[index]) begin
      total += counts[parts[index]];
      weight_sum += quantum(parts[index]);
    end
    foreach (parts[index]) begin
      real share;
      real expected;
      share    = real'(counts[parts[index]]) / real'(total);
      expected = real'(quantum(parts[index])) / real'(weight_sum);
      $display("%s: part %0d share %.4f expected %.4f of %0d ops", phase, parts[index], share,
               expected, total);
      if (share < expected * (1.0 - ShareTolerance * scale) ||
          share > expected * (1.0 + ShareTolerance * scale)) begin
        fail($sformatf(
             "%s: part %0d share %.4f, expected %.4f", phase, parts[index], share, expected));
      end
    end
  endtask

  // PHASES
  // Four ports into four partitions of slice 0, from an idle start.
  task automatic phase_enqueue();
    longint counts[NumParts];
    int     parts [       $];
    default_settings();
    part_cfg[0].weight = 8;
    part_cfg[1].weight = 4;
    part_cfg[2].weight = 2;
    part_cfg[3].weight = 2;
    reset_dut(5);
    for (int port = 0; port < NumPorts; port++) begin
      port_slice[port] = 0;
      port_parts[port].push_back(port);
      port_rate[port] = 100;
    end
    sources_on = 1'b1;
    run(1600);
    for (int part = 0; part < NumParts; part++) counts[part] = window_grants[part];
    parts = '{0, 1, 2, 3};
    check_shares("enqueue", counts, parts, 1.0);

    // Two cycles in the crossbar and its queue, then the issue stage.
    $display("enqueue: shortest handshake to issue %0d cycles", min_latency);
    if (min_latency != 2) fail($sformatf("enqueue: issue %0d cycles after handshake", min_latency));
    drain();

    // four ports into one partition take turns
    for (int port = 0; port < NumPorts; port++) begin
      port_parts[port].delete();
      port_parts[port].push_back(1);
      port_accepts[port] = 0;
    end
    sources_on = 1'b1;
    run(4000);
    sources_on = 1'b0;
    for (int port = 0; port < NumPorts; port++) begin
      real share;
      share = real'(port_accepts[port]) /
          real'(port_accepts[0] + port_accepts[1] + port_accepts[2] + port_accepts[3]);
      $display("enqueue: port %0d share %.4f of one partition", port, share);
      if (share < 0.25 * (1.0 - ShareTolerance) || share > 0.25 * (1.0 + ShareTolerance)) begin
        fail($sformatf("enqueue: port %0d took %.4f of one partition's queue", port, share));
      end
    end
    drain();
  endtask

  task automatic phase_shares();
    longint counts[NumParts];
    int     parts [       $];
    default_settings();
    part_cfg[0].weight = 8;
    part_cfg[1].weight = 4;
    part_cfg[2].weight = 2;
    part_cfg[3].weight = 2;
    reset_dut(5);
    for (int port = 0; port < NumPorts; port++) begin
      port_slice[port] = 0;
      port_parts[port].push_back(port);
      port_rate[port] = 100;
    end
    ready_pct  = 90;
    sources_on = 1'b1;
    run(200_000);
    for (int part = 0; part < NumParts; part++) counts[part] = grants[0][part];
    parts = '{0, 1, 2, 3};
    check_shares("shares", counts, parts, 1.0);
    check_bounds("shares", 0, 0, 3);
    for (int part = 0; part < 4; part++) begin
      if (full_cycles[0][part] == 0) fail($sformatf("shares: part %0d never reported full", part));
    end
    drain();
  endtask

  // Random traffic with retries, rewinds, installs and service ops everywhere.
  task automatic phase_rewind();
    default_settings();
    for (int part = 0; part < NumParts; part++) part_cfg[part].weight = WeightW'(part % 5);
    reset_dut(5);
    for (int port = 0; port < NumPorts; port++) begin
      for (int part = 0; part < NumParts; part++) port_parts[port].push_back(part);
      port_rate[port] = 90;
    end
    for (int slice = 0; slice < NumSlices; slice++) begin
      svc_pct[slice] = 10;
      for (int part = 0; part < NumParts; part++) offer_pct[slice][part] = 1;
    end
    ready_pct  = 80;
    retry_pct  = 6;
    wake_min   = 1;
    wake_max   = 40;
    sources_on = 1'b1;
    rsp_on     = 1'b1;
    run(15_000);
    wake_through_retry = 1'b1;
    run(15_000);
    $display("rewind: %0d commits, %0d retries, %0d squashed, %0d installs", commits, retries,
             squashed, installs);
    if (retries < 100 || squashed < 100) fail("rewind: too few retries to be a test");
    drain();
    $display("return: %0d reads, %0d write acks", rd_returned, wr_returned);
    if (rd_returned < 1000 || wr_returned < 1000) fail("return: too few responses");
  endtask

  // All partitions from every port, with retries, installs and service ops.
  task automatic start_mixed_traffic();
    default_settings();
    for (int part = 0; part < NumParts; part++) part_cfg[part].weight = WeightW'(1 + part % 3);
    reset_dut(5);
    for (int port = 0; port < NumPorts; port++) begin
      for (int part = 0; part < NumParts; part++) port_parts[port].push_back(part);
      port_rate[port] = 100;
    end
    for (int slice = 0; slice < NumSlices; slice++) begin
      svc_pct[slice] = 10;
      for (int part = 0; part < NumParts; part++) offer_pct[slice][part] = 1;
    end
    port_write_pct = 60;
    ready_pct      = 70;
    retry_pct      = 5;
    wake_max       = 20;
    sources_on     = 1'b1;
    rsp_on         = 1'b1;
  endtask

  // Reset in mid-traffic, with a request in the first cycle after it.
  task automatic phase_reset();
    start_mixed_traffic();
    run(3000);
    reset_dut(3);
    run(3000);
    $display("reset: %0d commits after reset", commits);
    if (commits < 1000) fail("reset: too little traffic after reset");
    drain();
  endtask

  // Single-bit errors in queued entries are corrected and counted.
  task automatic phase_queue_ecc();
    start_mixed_traffic();
    run(2000);

    // The slices stop taking ops for a while, and writes are rare because each
    // holds a write slot, so the queues are full of live entries when the bits
    // flip.
    port_write_pct = 10;
    ready_pct      = 0;
    run(300);
    ecc_corr_count   = 0;
    ecc_uncorr_count = 0;
    @(negedge clk);
    ->flip_queue_bits;
    ready_pct = 70;
    run(3000);
    $display("queue ecc: %0d corrected, %0d uncorrectable", ecc_corr_count, ecc_uncorr_count);
    if (ecc_corr_count < 50) fail("queue ecc: too few corrected entries to be a test");
    if (ecc_uncorr_count != 0) fail("queue ecc: a single-bit error was taken as uncorrectable");
    drain();
  endtask

  // STORE ERRORS
  // Word layouts from the specification: a queue word holds the request code
  // word in bits 114:0 and the two copies of the routing code word in bits
  // 134:115 and 154:135, a release word holds two 12-bit copies, and a line of
  // eight 72-bit code words is 576 bits.
  localparam int unsigned TestSlice = 2;
  localparam int unsigned QueueWordW = 155;
  localparam int unsigned RouteLsb = 115;
  localparam int unsigned RouteCopyLsb = 135;
  localparam int unsigned ReleaseCodeW = 12;
  localparam int unsigned ReleaseWordW = 2 * ReleaseCodeW;
  localparam int unsigned LineCodeW = 576;
  localparam int unsigned QueuePosW = $clog2(Cfg.PartQueueDepth);

  typedef enum int {
    StoreQueueRequest = 0,
    StoreQueueRoute   = 1,
    StoreRelease      = 2,
    StoreWriteData    = 3,
    StoreResponse     = 4
  } store_e;

  function automatic logic [31:0] expected_where(store_e store, int port, int pid, int position);
    logic [31:0] where;
    where        = '0;
    where[18:16] = 3'(store);
    where[13:12] = 2'(port);
    where[11:8]  = 4'(pid);
    where[4:0]   = 5'(position);
    return where;
  endfunction

  task automatic send_request(int port, int slice, int pid, op_kind_e kind, output int serial);
    request_t request;
    @(negedge clk);
    request.serial = next_serial++;
    request.port   = port;
    request.slice  = slice;
    request.pid    = pid;
    request.kind   = kind;
    request.line   = make_line(request.serial, slice, 1'b0);
    request.tag    = rob_tag_t'(request.serial);
    request.wslot  = -1;
    request.data   = random_line_data();
    request.mask   = (kind == OpRead) ? '0 : {$urandom, $urandom};
    requests[request.serial] = request;
    source_busy[port]        = 1'b1;
    lreq_valid_next[port]    = 1'b1;
    lreq_next[port].write    = (kind != OpRead);
    lreq_next[port].stash    = (kind == OpStash);
    lreq_next[port].pid      = pid_t'(pid);
    lreq_next[port].line     = request.line;
    lreq_next[port].mask     = request.mask;
    lreq_next[port].tag      = request.tag;
    lreq_data_next[port]     = request.data;
    lreq_valid               = lreq_valid_next;
    lreq                     = lreq_next;
    lreq_data                = lreq_data_next;
    serial                   = request.serial;
    while (source_busy[port]) @(negedge clk);
  endtask

  function automatic logic [LineCodeW-1:0] line_mask(bit two_bits);
    logic [LineCodeW-1:0] mask;
    mask = '0;
    mask[72*3+10] = 1'b1;
    if (two_bits) mask[72*3+41] = 1'b1;
    return mask;
  endfunction

  // Issue is stopped while the requests arrive, so the request under test,
  // partition 1's first, waits in row 32 of the queue RAM, and a write there
  // holds slot 0 of port 1. With both set, both copies of the routing part or
  // of the release word are damaged.
  task automatic queue_store_case(store_e store, bit two_bits, op_kind_e kind, bit both = 1'b0);
    int                    dummy;
    int                    serial;
    int                    row;
    logic [QueueWordW-1:0] queue_mask;
    logic [ReleaseWordW-1:0] release_mask;
    bit                    slot_busy;
    string                 name;

    bit lost;
    name = $sformatf("store %0d, %0d bits, kind %0d%s", store, two_bits ? 2 : 1, kind,
                     both ? ", both copies" : "");
    lost = two_bits && both;
    default_settings();
    reset_dut(5);
    stop_on = 1'b1;
    run(2);
    send_request(0, TestSlice, 0, OpRead, dummy);
    send_request(1, TestSlice, 1, kind, serial);
    run(3);

    row           = 1 << QueuePosW;
    damaged_wslot = 0;
    if (two_bits && store == StoreQueueRequest) damaged_serial = serial;
    if (two_bits && store == StoreQueueRoute) begin
      damaged_serial = serial;
      damaged_drop   = lost;
    end
    if (two_bits && store == StoreWriteData) wd_lost_serial = serial;
    wd_lost_reads    = 0;
    ecc_corr_count   = 0;
    ecc_uncorr_count = 0;
    err_slices.delete();
    err_wheres.delete();
    err_kinds.delete();

    queue_mask = '0;
    if (store == StoreQueueRequest) begin
      queue_mask[60] = 1'b1;
      if (two_bits) queue_mask[110] = 1'b1;
    end else begin
      queue_mask[RouteLsb+3] = 1'b1;
      if (two_bits) queue_mask[RouteLsb+18] = 1'b1;
      if (both) begin
        queue_mask[RouteCopyLsb+5] = 1'b1;
        if (two_bits) queue_mask[QueueWordW-2] = 1'b1;
      end
    end
    // Two flipped check bits leave the slot readable, so only the check
    // keeps it from being released.
    release_mask = '0;
    if (two_bits) begin
      release_mask[ReleaseCodeW-1] = 1'b1;
      release_mask[ReleaseCodeW-4] = 1'b1;
      if (both) begin
        release_mask[ReleaseWordW-1] = 1'b1;
        release_mask[ReleaseWordW-4] = 1'b1;
      end
    end else begin
      release_mask[1] = 1'b1;
      if (both) release_mask[ReleaseCodeW+2] = 1'b1;
    end

    @(negedge clk);
    case (store)
      StoreQueueRequest, StoreQueueRoute:
      u_dut.g_slice[TestSlice].u_slice.u_queue_ram.g_model.inject_error(row, queue_mask);
      StoreRelease:
      u_dut.g_slice[TestSlice].u_slice.u_release_ram.g_model.inject_error(row, release_mask);
      default:
      u_dut.g_slice[TestSlice].u_slice.g_port[1].u_wbuf.u_ram.g_model.inject_error(
          0, line_mask(two_bits));
    endcase
    stop_on = 1'b0;
    drain();
    run(5);

    // outcomes
    slot_busy = u_dut.g_slice[TestSlice].u_slice.g_port[1].u_wbuf.busy_q[0];
    $display("store ecc: %s: %0d corrected, %0d uncorrectable, %0d logged, slot %s", name,
             ecc_corr_count, ecc_uncorr_count, err_slices.size(), slot_busy ? "busy" : "free");
    if (two_bits) begin
      if (ecc_corr_count != 0 || ecc_uncorr_count != 1 || err_slices.size() != 1) begin
        fail($sformatf("store ecc: %s counted or logged wrongly", name));
      end else if (err_slices[0] != TestSlice || err_wheres[0] != ((store == StoreWriteData) ?
                   expected_where(store, 1, 0, 0) : expected_where(store, 0, 1, 0))) begin
        fail($sformatf("store ecc: %s logged at slice %0d where 0x%08x", name, err_slices[0],
                       err_wheres[0]));
      end else if (err_kinds[0] != (lost ? ErrLost : ErrXbar)) begin
        fail($sformatf("store ecc: %s logged as kind %0d", name, err_kinds[0]));
      end
    end else if (ecc_corr_count != 1 || ecc_uncorr_count != 0 || err_slices.size() != 0) begin
      fail($sformatf("store ecc: %s counted or logged wrongly", name));
    end
    if ((store == StoreQueueRequest || store == StoreQueueRoute) &&
        damaged_issued != (two_bits ? 1 : 0)) begin
      fail($sformatf("store ecc: %s issued %0d damaged ops", name, damaged_issued));
    end
    if (store == StoreWriteData && wd_lost_reads != (two_bits ? 1 : 0)) begin
      fail($sformatf("store ecc: %s flagged %0d write-data reads", name, wd_lost_reads));
    end
    if (kind != OpRead && slot_busy != (store == StoreRelease && lost)) begin
      fail($sformatf("store ecc: %s left the write slot %s", name, slot_busy ? "busy" : "free"));
    end
  endtask

  // Count and head position of a slice's return queue for port 0
  task automatic ret_queue(int slice, output int count, output int head);
    case (slice)
      0: begin
        count = int'(u_dut.u_ret.g_slice[0].count_q[0]);
        head  = int'(u_dut.u_ret.g_slice[0].head_q[0]);
      end
      1: begin
        count = int'(u_dut.u_ret.g_slice[1].count_q[0]);
        head  = int'(u_dut.u_ret.g_slice[1].head_q[0]);
      end
      2: begin
        count = int'(u_dut.u_ret.g_slice[2].count_q[0]);
        head  = int'(u_dut.u_ret.g_slice[2].head_q[0]);
      end
      default: begin
        count = int'(u_dut.u_ret.g_slice[3].count_q[0]);
        head  = int'(u_dut.u_ret.g_slice[3].head_q[0]);
      end
    endcase
  endtask

  // Every slice answers port 0 on every cycle, so port 0's queues stay full,
  // and the entry behind a full queue's head cannot be read in this cycle.
  task automatic response_store_case(bit two_bits);
    int slice;
    int count;
    int head;
    int position;
    int index;
    default_settings();
    reset_dut(5);
    rsp_on       = 1'b1;
    rsp_to_port0 = 1'b1;
    run(20);
    ecc_corr_count   = 0;
    ecc_uncorr_count = 0;
    err_slices.delete();
    err_wheres.delete();

    slice = -1;
    while (slice < 0) begin
      @(negedge clk);
      for (int candidate = 0; candidate < NumSlices; candidate++) begin
        ret_queue(candidate, count, head);
        if (slice < 0 && count >= 2) slice = candidate;
      end
    end
    ret_queue(slice, count, head);
    position = (head + 1) % int'(Cfg.RetQueueDepth);
    index    = rd_expect[slice][0].size() - count + 1;
    rd_expect[slice][0][index].lost = two_bits;
    case (slice)
      0: u_dut.u_ret.g_slice[0].u_ram.g_model.inject_error(position, line_mask(two_bits));
      1: u_dut.u_ret.g_slice[1].u_ram.g_model.inject_error(position, line_mask(two_bits));
      2: u_dut.u_ret.g_slice[2].u_ram.g_model.inject_error(position, line_mask(two_bits));
      default: u_dut.u_ret.g_slice[3].u_ram.g_model.inject_error(position, line_mask(two_bits));
    endcase
    run(20);
    rsp_to_port0 = 1'b0;
    drain();

    $display("store ecc: response, %0d bits: %0d corrected, %0d uncorrectable, %0d lost lines",
             two_bits ? 2 : 1, ecc_corr_count, ecc_uncorr_count, lost_returned);
    if (ecc_corr_count != (two_bits ? 0 : 1) || ecc_uncorr_count != (two_bits ? 1 : 0) ||
        lost_returned != (two_bits ? 1 : 0)) begin
      fail($sformatf("store ecc: response with %0d bits counted wrongly", two_bits ? 2 : 1));
    end
    if (two_bits && (err_slices.size() != 1 || err_slices[0] != slice ||
                     err_wheres[0] != expected_where(StoreResponse, 0, 0, position))) begin
      fail("store ecc: lost response logged wrongly");
    end else if (!two_bits && err_slices.size() != 0) begin
      fail("store ecc: corrected response logged");
    end
  endtask

  // Every write slot of one port at one slice holds a write whose release
  // word lost its first copy. Each slot must come free from the second copy,
  // and the port must then take a full window of writes there again.
  task automatic release_many_case();
    int                      serial;
    logic [ReleaseWordW-1:0] release_mask;
    default_settings();
    reset_dut(5);
    stop_on = 1'b1;
    run(2);
    for (int part = 0; part < int'(Cfg.WdataSlots); part++) begin
      send_request(1, TestSlice, part % NumParts, OpWrite, serial);
    end
    run(3);
    ecc_corr_count   = 0;
    ecc_uncorr_count = 0;
    err_slices.delete();
    err_wheres.delete();
    err_kinds.delete();
    release_mask = '0;
    release_mask[ReleaseCodeW-1] = 1'b1;
    release_mask[ReleaseCodeW-4] = 1'b1;
    // The model takes one injection per edge.
    for (int part = 0; part < int'(Cfg.WdataSlots); part++) begin
      @(negedge clk);
      u_dut.g_slice[TestSlice].u_slice.u_release_ram.g_model.inject_error(
          (part % NumParts) << QueuePosW, release_mask);
    end
    stop_on = 1'b0;
    drain();
    run(5);
    $display("store ecc: %0d release words with one lost copy: %0d uncorrectable, %0d logged",
             Cfg.WdataSlots, ecc_uncorr_count, err_slices.size());
    if (ecc_uncorr_count != int'(Cfg.WdataSlots) || err_slices.size() != int'(Cfg.WdataSlots)) begin
      fail("store ecc: lost release copies counted or logged wrongly");
    end
    foreach (err_kinds[index]) begin
      if (err_kinds[index] != ErrXbar) fail("store ecc: a lost release copy logged as LOST");
    end
    if (u_dut.g_slice[TestSlice].u_slice.g_port[1].u_wbuf.busy_q != '0) begin
      fail("store ecc: a write slot stayed busy after a lost release copy");
    end
    for (int part = 0; part < int'(Cfg.WdataSlots); part++) begin
      send_request(1, TestSlice, part % NumParts, OpWrite, serial);
    end
    drain();
  endtask

  task automatic phase_store_ecc();
    for (int two_bits = 0; two_bits < 2; two_bits++) begin
      queue_store_case(StoreQueueRequest, two_bits != 0, OpWrite);
      queue_store_case(StoreQueueRequest, two_bits != 0, OpRead);
      queue_store_case(StoreQueueRequest, two_bits != 0, OpStash);
      queue_store_case(StoreQueueRoute, two_bits != 0, OpWrite);
      queue_store_case(StoreQueueRoute, two_bits != 0, OpRead);
      queue_store_case(StoreQueueRoute, two_bits != 0, OpWrite, 1'b1);
      queue_store_case(StoreQueueRoute, two_bits != 0, OpRead, 1'b1);
      queue_store_case(StoreRelease, two_bits != 0, OpWrite);
      queue_store_case(StoreRelease, two_bits != 0, OpWrite, 1'b1);
      queue_store_case(StoreWriteData, two_bits != 0, OpWrite);
      queue_store_case(StoreWriteData, two_bits != 0, OpStash);
      response_store_case(two_bits != 0);
    end
    release_many_case();
  endtask

  // A blocked partition and heavy neighbours must not hold back installs.
  task automatic phase_installs();
    default_settings();
    part_cfg[0].weight = 8;
    part_cfg[1].weight = 4;
    part_cfg[2].weight = 2;
    part_cfg[5].weight = 2;
    reset_dut(5);
    for (int port = 0; port < 3; port++) begin
      port_slice[port] = 0;
      port_parts[port].push_back(port);
      port_rate[port] = 100;
    end
    port_slice[3] = 0;
    port_parts[3].push_back(5);
    port_rate[3] = 100;
    for (int part = 0; part < NumParts; part++)
      offer_pct[0][part] = (part == 5 || part == 7) ? 20 : 5;
    sources_on          = 1'b1;
    forced_retry_slice  = 0;
    forced_retry_part   = 5;
    forced_block_cycles = 5000;
    run(8000);
    if (forced_retry_part != -1) fail("installs: the forced retry never happened");
    $display("installs: %0d installs, part 5 %0d ops, part 7 %0d ops, longest install wait %0d ops",
             installs, grants[0][5], grants[0][7], max_offer_wait);
    check_bounds("installs", 0, 5, 7);
    drain();
  endtask

  // The walker keeps its reserved share under load and takes idle slots.
  task automatic phase_service();
    longint counts    [NumParts];
    int     parts     [       $];
    longint total;
    real    svc_share;
    default_settings();
    part_cfg[0].weight = 8;
    part_cfg[1].weight = 4;
    part_cfg[2].weight = 2;
    part_cfg[3].weight = 2;
    rekey_share        = ShareW'(2);
    reset_dut(5);
    for (int port = 0; port < NumPorts; port++) begin
      port_slice[port] = 0;
      port_parts[port].push_back(port);
      port_rate[port] = 100;
    end
    svc_pct[0] = 100;
    sources_on = 1'b1;
    run(20_000);
    total = svc_grants[0];
    for (int part = 0; part < NumParts; part++) begin
      counts[part] = grants[0][part];
      total += grants[0][part];
    end
    svc_share = real'(svc_grants[0]) / real'(total);
    $display("service: share %.4f of %0d ops, reserved %.4f", svc_share, total, 2.0 / RoundSlots);
    if (svc_share < 2.0 / RoundSlots * (1.0 - ShareTolerance) ||
        svc_share > 2.0 / RoundSlots * (1.0 + ShareTolerance)) begin
      fail($sformatf("service: share %.4f under load", svc_share));
    end
    parts = '{0, 1, 2, 3};
    check_shares("service", counts, parts, 1.0);
    check_bounds("service", 0, 0, 3);

    // idle partitions: service takes every slot
    sources_on = 1'b0;
    run(500);
    svc_grants[0]   = 0;
    ready_cycles[0] = 0;
    run(2000);
    $display("service: %0d of %0d ready cycles with partitions idle", svc_grants[0],
             ready_cycles[0]);
    if (svc_grants[0] < ready_cycles[0] - 2) fail("service: idle slots not given to service");

    // a share above 16 is taken as 16, every slot
    rekey_share = ShareW'(20);
    sources_on  = 1'b1;
    run(500);
    svc_grants[0]   = 0;
    ready_cycles[0] = 0;
    run(2000);
    $display("service: %0d of %0d ready cycles at share 20 under load", svc_grants[0],
             ready_cycles[0]);
    if (svc_grants[0] < ready_cycles[0] - 2) fail("service: share 20 not served as 16");
    drain();
  endtask

  // During a rekey the refill cycles keep their share of every 16 cycles
  // whatever the load, and take only ops that leave the cipher's first
  // datapath free. Issue stops are sprinkled in.
  task automatic phase_refill();
    longint counts[NumParts];
    int     parts [       $];
    default_settings();
    part_cfg[0].weight = 8;
    part_cfg[1].weight = 4;
    part_cfg[2].weight = 2;
    part_cfg[3].weight = 2;
    rekey_share        = ShareW'(4);
    reset_dut(5);
    rekey_mode <= '1;
    for (int port = 0; port < NumPorts; port++) begin
      for (int part = 0; part < 4; part++) port_parts[port].push_back(part);
      port_rate[port] = 100;
    end
    for (int slice = 0; slice < NumSlices; slice++) begin
      svc_pct[slice] = 60;
      for (int part = 0; part < NumParts; part++) offer_pct[slice][part] = 2;
    end
    ready_pct  = 90;
    stop_pct   = 3;
    retry_pct  = 2;
    sources_on = 1'b1;
    rsp_on     = 1'b1;
    run(20_000);
    for (int slice = 0; slice < NumSlices; slice++) begin
      $display("refill: slice %0d %0d refill cycles of %0d, share 4 of 16", slice,
               refill_cycles[slice], mode_cycles[slice]);
      if (refill_cycles[slice] * 16 < (mode_cycles[slice] - 16) * 4 ||
          refill_cycles[slice] * 16 > (mode_cycles[slice] + 16) * 4) begin
        fail($sformatf("refill: slice %0d refill cycles off their share", slice));
      end
      if (svc_grants[slice] == 0) fail($sformatf("refill: slice %0d issued no service op", slice));
    end
    stop_pct = 0;
    drain();
    rekey_mode <= '0;
    run(2);
  endtask

  // MAIN
  string selected;
  string test_name;

  initial begin
    errors = 0;
    cycle  = 0;
    // Fall from high, so that the reset stages see an edge whatever the
    // random start value of rst_n
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    clear_model();
    default_settings();
    if (!$value$plusargs("phase=%s", selected)) selected = "all";
    if (!$value$plusargs("test=%s", test_name)) test_name = "arb";

    if (selected == "all" || selected == "enqueue") phase_enqueue();
    if (selected == "all" || selected == "rewind") phase_rewind();
    if (selected == "all" || selected == "reset") phase_reset();
    if (selected == "all" || selected == "queue_ecc") phase_queue_ecc();
    if (selected == "all" || selected == "store_ecc") phase_store_ecc();
    if (selected == "all" || selected == "installs") phase_installs();
    if (selected == "all" || selected == "service") phase_service();
    if (selected == "all" || selected == "refill") phase_refill();
    if (selected == "all" || selected == "shares") phase_shares();

    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %s", test_name, first_error);
      $fatal(1);
    end
  end

  initial begin
    #(longint'(WatchdogCycles) * 10);
    $display("FAIL %s: watchdog after %0d cycles", test_name, WatchdogCycles);
    $fatal(1);
  end

endmodule
