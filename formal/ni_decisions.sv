// Decisions that fix one partition's later outcomes, compared between two slices as each is made.
module ni_decisions
  import cb_pkg::*;
#(
    parameter int unsigned Requests = 4,
    parameter int unsigned PartPort = 0,  // the watched partition's requests use only this port
    localparam int unsigned TapsW = 3 + 2 * $bits(cb_pipe_t) + $bits(line_t)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input pid_t                  part_i,
    input logic                  clean_i,  // no SAE so far
    input logic [1:0][TapsW-1:0] taps_i    // decision_taps of each slice_copy
);

  localparam int unsigned Copies = 2;

  // TAPS
  logic     [Copies-1:0] advance;   // K and D3 move on
  cb_pipe_t [Copies-1:0] k_stage;   // the K register, into D1
  logic     [Copies-1:0] k_alloc;   // the op in K took a new MSHR
  cb_pipe_t [Copies-1:0] d3_stage;
  logic     [Copies-1:0] d3_write;  // D3 writes its data line
  line_t    [Copies-1:0] d3_value;  // the whole line as written

  for (genvar copy = 0; copy < Copies; copy++) begin : g_taps
    assign {advance[copy], k_stage[copy], k_alloc[copy], d3_stage[copy], d3_write[copy],
            d3_value[copy]} = taps_i[copy];
  end

  localparam int unsigned SlotW = $clog2(Requests);
  localparam int unsigned Mshrs = 1 << $bits(mshr_id_t);

  typedef logic [SlotW-1:0] slot_t;

  // The data line that holds a request's line after K: the line hit, the
  // line claimed, or the line that the MSHR it merged into has claimed
  typedef struct packed {
    logic      claim;   // an allocating miss claimed the line
    logic      victim;  // the claimed line was drawn as a victim
    logic      placed;  // the request's line has a data line
    line_idx_t line;
  } decision_t;

  typedef struct packed {
    line_idx_t line;
    line_t     value;
  } written_t;

  // PER COPY
  logic      [Copies-1:0]               decide;
  slot_t     [Copies-1:0]               decide_slot;
  decision_t [Copies-1:0]               decision;
  logic      [Copies-1:0]               write;
  slot_t     [Copies-1:0]               write_slot;
  written_t  [Copies-1:0]               written;
  logic      [Copies-1:0][Requests-1:0] decided_q;
  decision_t [Copies-1:0][Requests-1:0] decision_q;
  logic      [Copies-1:0][Requests-1:0] written_seen_q;
  written_t  [Copies-1:0][Requests-1:0] written_q;
  decision_t [Copies-1:0][   Mshrs-1:0] mshr_line_q;
  slot_t     [Copies-1:0][   Mshrs-1:0] mshr_last_q;  // last request whose bytes the install carries
  slot_t     [Copies-1:0][   Mshrs-1:0] install_slot_q;  // the same, for the install between K and D3

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    // Only the fields that a decision reads are used.
    // verilator lint_off UNUSEDSIGNAL
    cb_pipe_t k;
    cb_pipe_t d3;
    // verilator lint_on UNUSEDSIGNAL
    logic     k_request;

    assign k = k_stage[copy];
    assign d3 = d3_stage[copy];
    assign k_request = k.op.kind == OpRead || k.op.kind == OpWrite || k.op.kind == OpStash;

    // K DECISION
    // A retry leaves no decision, and the request comes back to K.
    assign decide[copy] = advance[copy] && k.valid && k_request && k.op.pid == part_i &&
        k.op.port == port_id_t'(PartPort) && k.act != ActRetry;
    assign decide_slot[copy] = slot_t'(k.op.tag);

    always_comb begin
      decision[copy] = '0;
      case (k.act)
        ActReadHit, ActWriteHit: begin
          decision[copy].placed = 1'b1;
          decision[copy].line   = k.hit_line;
        end
        ActAlloc: begin
          decision[copy].claim  = 1'b1;
          decision[copy].victim = k.avictim;
          decision[copy].placed = 1'b1;
          decision[copy].line   = k.aline;
        end
        ActMerge: begin
          if (!k_alloc[copy]) begin
            decision[copy].placed = mshr_line_q[copy][k.kmshr].placed;
            decision[copy].line   = mshr_line_q[copy][k.kmshr].line;
          end
        end
        default: ;
      endcase
    end

    // BYTES WRITTEN
    // A write hit is keyed by its own request. An install carries the bytes
    // of every write merged into its MSHR, so it is keyed by the last of them,
    // or by the allocating miss when none merged. Either way the line then
    // holds memory's copy with the list's writes up to that request applied.
    // The key is taken as the install leaves K, because its MSHR is free from
    // then on and a new miss can take it before the install reaches D3.
    logic k_install;
    logic d3_hit_write;
    logic d3_install;

    assign k_install = advance[copy] && k.valid && k.act == ActInstall &&
        k.op.kind == OpInstall && k.op.pid == part_i;

    assign d3_hit_write = d3.act == ActWriteHit && d3.op.port == port_id_t'(PartPort);
    assign d3_install = d3.act == ActInstall && d3.op.kind == OpInstall;
    assign write[copy] = advance[copy] && d3.valid && d3_write[copy] &&
        d3.op.pid == part_i && (d3_hit_write || d3_install);
    assign write_slot[copy] = d3_install ? install_slot_q[copy][d3.kmshr] : slot_t'(d3.op.tag);
    assign written[copy].line = d3_install ? d3.op.dline : d3.hit_line;
    assign written[copy].value = d3_value[copy];

    // RECORDS
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        decided_q[copy]      <= '0;
        written_seen_q[copy] <= '0;
        mshr_line_q[copy]    <= '0;
        mshr_last_q[copy]    <= '0;
        install_slot_q[copy] <= '0;
      end else begin
        if (decide[copy]) begin
          decided_q[copy][decide_slot[copy]]  <= 1'b1;
          decision_q[copy][decide_slot[copy]] <= decision[copy];
          if (k.act == ActAlloc || k_alloc[copy]) begin
            mshr_line_q[copy][k.kmshr] <= decision[copy];
            mshr_last_q[copy][k.kmshr] <= decide_slot[copy];
          end else if (k.act == ActMerge && k.op.kind != OpRead) begin
            mshr_last_q[copy][k.kmshr] <= decide_slot[copy];
          end
        end
        if (k_install) install_slot_q[copy][k.kmshr] <= mshr_last_q[copy][k.kmshr];
        if (write[copy]) begin
          written_seen_q[copy][write_slot[copy]] <= 1'b1;
          written_q[copy][write_slot[copy]] <= written[copy];
        end
      end
    end

    decide_once_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !decide[copy] || !decided_q[copy][decide_slot[copy]]);
  end

  // BOTH COPIES
  // A decision is compared in the cycle that the later copy makes it.
  logic [Copies-1:0][Requests-1:0] decided;
  decision_t [Copies-1:0][Requests-1:0] decision_view;
  logic [Copies-1:0][Requests-1:0] written_seen;
  written_t [Copies-1:0][Requests-1:0] written_view;

  always_comb begin
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      decided[copy] = decided_q[copy];
      decision_view[copy] = decision_q[copy];
      written_seen[copy] = written_seen_q[copy];
      written_view[copy] = written_q[copy];
      if (decide[copy]) begin
        decided[copy][decide_slot[copy]] = 1'b1;
        decision_view[copy][decide_slot[copy]] = decision[copy];
      end
      if (write[copy]) begin
        written_seen[copy][write_slot[copy]] = 1'b1;
        written_view[copy][write_slot[copy]] = written[copy];
      end
    end
  end

  for (genvar index = 0; index < Requests; index++) begin : g_index
    same_decision_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(clean_i && decided[0][index] && decided[1][index]) ||
        decision_view[0][index] == decision_view[1][index]);

    same_bytes_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(clean_i && written_seen[0][index] && written_seen[1][index]) ||
        written_view[0][index] == written_view[1][index]);
  end

endmodule
