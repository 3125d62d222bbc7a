// Memory of one slice copy: latency and read order chosen outside, written lines kept.
module mem_model
  import cb_pkg::*;
#(
    parameter int unsigned Reads  = 4,
    parameter int unsigned Writes = 4,
    parameter int unsigned Kept   = 4   // written lines held
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  line_t                    image_i,  // equal in both copies
    input  logic                     ar_accept_i,
    input  logic                     aw_accept_i,
    input  logic                     w_accept_i,
    input  logic                     r_answer_i,
    input  logic [$clog2(Reads)-1:0] r_pick_i,
    input  logic                     b_answer_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the handshakes, IDs, addresses, W data and strobes are read.
    input  cb_mem_req_t              axi_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output cb_mem_rsp_t              axi_rsp_o,
    output logic                     full_o     // a write found no room to keep its line
);

  localparam int unsigned ReadW = $clog2(Reads);
  localparam int unsigned WriteW = $clog2(Writes);
  localparam int unsigned KeptW = $clog2(Kept);

  // A line never written reads as a function of its address and the image
  function automatic line_t line_data(line_t image, line_addr_t line);
    return image ^ line_t'({WordsPerLine{22'(line), 42'(line)}});
  endfunction

  // WRITTEN LINES
  logic       [Kept-1:0] kept_valid_q;
  line_addr_t [Kept-1:0] kept_line_q;
  line_t      [Kept-1:0] kept_data_q;

  function automatic line_t stored(line_addr_t line, logic [Kept-1:0] valid,
                                   line_addr_t [Kept-1:0] lines, line_t [Kept-1:0] data,
                                   line_t image);
    stored = line_data(image, line);
    for (int unsigned slot = 0; slot < Kept; slot++) begin
      if (valid[slot] && lines[slot] == line) stored = data[slot];
    end
  endfunction

  // READS
  logic [Reads-1:0] read_busy_q;
  logic [Reads-1:0][MemIdW-1:0] read_id_q;
  line_addr_t [Reads-1:0] read_line_q;
  logic read_free_any;
  logic [ReadW-1:0] read_free;

  always_comb begin
    read_free_any = 1'b0;
    read_free = '0;
    for (int unsigned slot = 0; slot < Reads; slot++) begin
      if (!read_busy_q[slot] && !read_free_any) begin
        read_free_any = 1'b1;
        read_free = ReadW'(slot);
      end
    end
  end

  // A read waits while another of its ID is out, which keeps same-ID reads in order
  logic id_busy;

  always_comb begin
    id_busy = 1'b0;
    for (int unsigned slot = 0; slot < Reads; slot++) begin
      if (read_busy_q[slot] && read_id_q[slot] == axi_req_i.ar.id) id_busy = 1'b1;
    end
  end

  logic ar_fire;
  logic r_fire;

  assign ar_fire = axi_req_i.ar_valid && axi_rsp_o.ar_ready;
  assign r_fire = axi_rsp_o.r_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= '0;
    end else begin
      if (r_fire) read_busy_q[r_pick_i] <= 1'b0;
      if (ar_fire) read_busy_q[read_free] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_fire) begin
      read_id_q[read_free] <= axi_req_i.ar.id;
      read_line_q[read_free] <= line_addr_t'(axi_req_i.ar.addr >> LineOffW);
    end
  end

  // WRITES
  // W data lands at its handshake. B answers the oldest burst whose W has arrived.
  logic [Writes-1:0][MemIdW-1:0] aw_id_q;
  line_addr_t [Writes-1:0] aw_line_q;
  logic [WriteW:0] aw_count_q;
  logic [WriteW:0] w_count_q;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  line_addr_t w_line;
  line_t w_old;
  line_t w_new;
  logic w_found;
  logic [KeptW-1:0] w_slot;

  assign aw_fire = axi_req_i.aw_valid && axi_rsp_o.aw_ready;
  assign w_fire = axi_req_i.w_valid && axi_rsp_o.w_ready;
  assign b_fire = axi_rsp_o.b_valid;
  assign w_line = aw_line_q[WriteW'(w_count_q)];
  assign w_old = stored(w_line, kept_valid_q, kept_line_q, kept_data_q, image_i);

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < StrbW; byte_index++) begin
      w_new[8*byte_index+:8] = axi_req_i.w.strb[byte_index] ? axi_req_i.w.data[8*byte_index+:8] :
          w_old[8*byte_index+:8];
    end
    w_found = 1'b0;
    w_slot = '0;
    for (int unsigned slot = 0; slot < Kept; slot++) begin
      if (kept_valid_q[slot] && kept_line_q[slot] == w_line) begin
        w_found = 1'b1;
        w_slot = KeptW'(slot);
      end
    end
    for (int unsigned slot = 0; slot < Kept; slot++) begin
      if (!w_found && !kept_valid_q[slot]) begin
        w_found = 1'b1;
        w_slot = KeptW'(slot);
      end
    end
  end

  assign full_o = w_fire && !w_found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
      w_count_q <= '0;
      kept_valid_q <= '0;
    end else begin
      aw_count_q <= aw_count_q + (WriteW + 1)'(aw_fire) - (WriteW + 1)'(b_fire);
      w_count_q <= w_count_q + (WriteW + 1)'(w_fire) - (WriteW + 1)'(b_fire);
      if (w_fire && w_found) kept_valid_q[w_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_fire) begin
      for (int unsigned slot = 0; slot + 1 < Writes; slot++) begin
        aw_id_q[slot] <= aw_id_q[slot+1];
        aw_line_q[slot] <= aw_line_q[slot+1];
      end
    end
    if (aw_fire) begin
      aw_id_q[WriteW'(aw_count_q - (WriteW + 1)'(b_fire))] <= axi_req_i.aw.id;
      aw_line_q[WriteW'(aw_count_q - (WriteW + 1)'(b_fire))] <=
          line_addr_t'(axi_req_i.aw.addr >> LineOffW);
    end
    if (w_fire && w_found) begin
      kept_line_q[w_slot] <= w_line;
      kept_data_q[w_slot] <= w_new;
    end
  end

  // RESPONSES
  always_comb begin
    axi_rsp_o = '0;
    axi_rsp_o.ar_ready = ar_accept_i && read_free_any && !id_busy;
    axi_rsp_o.aw_ready = aw_accept_i && (32'(aw_count_q) < Writes);
    axi_rsp_o.w_ready = w_accept_i && (w_count_q < aw_count_q);
    axi_rsp_o.r_valid = r_answer_i && read_busy_q[r_pick_i];
    axi_rsp_o.r.id = read_id_q[r_pick_i];
    axi_rsp_o.r.data = stored(read_line_q[r_pick_i], kept_valid_q, kept_line_q, kept_data_q,
                              image_i);
    axi_rsp_o.r.resp = RespOkay;
    axi_rsp_o.r.last = 1'b1;
    axi_rsp_o.b_valid = b_answer_i && (w_count_q != '0);
    axi_rsp_o.b.id = aw_id_q[0];
    axi_rsp_o.b.resp = RespOkay;
  end

endmodule
