// Outcomes and answers of one partition compared between two slices.
module ni_check
  import cb_pkg::*;
#(
    parameter int unsigned Requests = 4,
    parameter int unsigned PartPort = 0  // the watched partition's requests use only this port
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input pid_t                                 part_i,
    input logic          [Requests-1:0]         write_i,  // kind of each listed request
    input logic          [         1:0]         send_i,
    input cb_commit_t    [         1:0]         commit_i,
    // verilator lint_off UNUSEDSIGNAL
    input cb_slice_evt_t [         1:0]         evt_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic          [         1:0]         rd_fire_i,
    input cb_slc_rdrsp_t [         1:0]         rd_i,
    input logic          [         1:0]         wr_fire_i,
    input cb_slc_wrack_t [         1:0]         wr_i
);

  localparam int unsigned Copies = 2;
  localparam int unsigned IndexW = $clog2(Requests + 1);
  localparam int unsigned SlotW = $clog2(Requests);

  typedef logic [IndexW-1:0] index_t;
  typedef logic [SlotW-1:0] slot_t;

  typedef struct packed {
    logic hit;
    logic miss;
  } outcome_t;

  // An SAE may change what a partition sees, so answers after one are not compared
  logic clean_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) clean_q <= 1'b1;
    else if (evt_i[0].sae || evt_i[1].sae) clean_q <= 1'b0;
  end

  // RECORDS
  // Outcomes are kept in commit order and answers by tag, which is the index
  // of the request in the list.
  index_t   [Copies-1:0]                sent_q;
  index_t   [Copies-1:0]                committed_q;
  outcome_t [Copies-1:0][Requests-1:0]  outcome_q;
  logic     [Copies-1:0][Requests-1:0]  outcome_seen_q;
  logic     [Copies-1:0][Requests-1:0][1:0] read_resp_q;
  line_t    [Copies-1:0][Requests-1:0]  read_data_q;
  logic     [Copies-1:0][Requests-1:0]  read_seen_q;
  logic     [Copies-1:0][Requests-1:0][1:0] write_resp_q;
  logic     [Copies-1:0][Requests-1:0]  write_seen_q;

  logic     [Copies-1:0] part_commit;
  logic     [Copies-1:0] part_read;
  logic     [Copies-1:0] part_write;
  slot_t    [Copies-1:0] read_slot;
  slot_t    [Copies-1:0] write_slot;
  outcome_t [Copies-1:0] outcome;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    assign part_commit[copy] = commit_i[copy].valid && !commit_i[copy].retry &&
        commit_i[copy].pid == part_i;
    assign part_read[copy] = rd_fire_i[copy] && rd_i[copy].port == port_id_t'(PartPort);
    assign part_write[copy] = wr_fire_i[copy] && wr_i[copy].port == port_id_t'(PartPort);
    assign read_slot[copy] = slot_t'(rd_i[copy].tag);
    assign write_slot[copy] = slot_t'(wr_i[copy].tag);
    assign outcome[copy].hit = evt_i[copy].hit && evt_i[copy].hit_pid == part_i;
    assign outcome[copy].miss = evt_i[copy].miss && evt_i[copy].miss_pid == part_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sent_q[copy]         <= '0;
        committed_q[copy]    <= '0;
        outcome_seen_q[copy] <= '0;
        read_seen_q[copy]    <= '0;
        write_seen_q[copy]   <= '0;
      end else begin
        if (send_i[copy]) sent_q[copy] <= sent_q[copy] + 1'b1;
        if (part_commit[copy] && 32'(committed_q[copy]) < Requests) begin
          committed_q[copy] <= committed_q[copy] + 1'b1;
          outcome_seen_q[copy][slot_t'(committed_q[copy])] <= 1'b1;
          outcome_q[copy][slot_t'(committed_q[copy])] <= outcome[copy];
        end
        if (part_read[copy]) begin
          read_seen_q[copy][read_slot[copy]] <= 1'b1;
          read_resp_q[copy][read_slot[copy]] <= rd_i[copy].resp;
          read_data_q[copy][read_slot[copy]] <= rd_i[copy].data;
        end
        if (part_write[copy]) begin
          write_seen_q[copy][write_slot[copy]] <= 1'b1;
          write_resp_q[copy][write_slot[copy]] <= wr_i[copy].resp;
        end
      end
    end

    // EACH COPY
    // Every answer on the watched port names a sent request of its own kind,
    // and no request is answered twice.
    read_names_request_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !part_read[copy] || (32'(rd_i[copy].tag) < 32'(sent_q[copy]) &&
        !write_i[read_slot[copy]] && !read_seen_q[copy][read_slot[copy]]));

    write_names_request_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !part_write[copy] || (32'(wr_i[copy].tag) < 32'(sent_q[copy]) &&
        write_i[write_slot[copy]] && !write_seen_q[copy][write_slot[copy]]));

    commit_after_send_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !part_commit[copy] || committed_q[copy] < sent_q[copy]);
  end

  // BOTH COPIES
  for (genvar index = 0; index < Requests; index++) begin : g_index
    same_outcome_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(clean_q && outcome_seen_q[0][index] && outcome_seen_q[1][index]) ||
        outcome_q[0][index] == outcome_q[1][index]);

    same_read_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(clean_q && read_seen_q[0][index] && read_seen_q[1][index]) ||
        (read_resp_q[0][index] == read_resp_q[1][index] &&
        read_data_q[0][index] == read_data_q[1][index]));

    same_write_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(clean_q && write_seen_q[0][index] && write_seen_q[1][index]) ||
        write_resp_q[0][index] == write_resp_q[1][index]);
  end

endmodule
