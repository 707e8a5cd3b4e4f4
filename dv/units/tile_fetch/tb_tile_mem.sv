// Read-only memory model behind one client port: latency, random ready, out-of-order beats, errors,
// and one response lane per memory port, each carrying one beat per clock

module tb_tile_mem
  import dm_tbr_pkg::*;
  import tb_tile_pkg::*;
#(
    parameter int unsigned LATENCY = 150,
    parameter int unsigned JITTER  = 24
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        req_valid_i,
    output logic        req_ready_o,
    input  mem_rd_req_t req_i,

    output logic        [AXI_PORTS-1:0] rsp_valid_o,
    output mem_rd_rsp_t [AXI_PORTS-1:0] rsp_o
);

  typedef struct {
    line_addr_t line;
    logic [7:0] tag;
    longint due;
    int beats;
    int port;
  } pending_t;

  int unsigned ready_pct = 70;
  longint cycle = 0;
  pending_t pending[$];
  logic [255:0] in_flight;
  int unsigned reads = 0;
  int unsigned errors = 0;
  int unsigned both_lanes = 0;

  // Port of a line, from the byte address bits 6, 12, 18, 24, 30 and 36
  function automatic int port_of(line_addr_t line);
    logic [ADDR_W-1:0] a;
    a = {line, 6'd0};
    return int'(a[6] ^ a[12] ^ a[18] ^ a[24] ^ a[30] ^ a[36]);
  endfunction

  // Outstanding reads whose line lies in [lo, hi)
  function automatic int outstanding_in(line_addr_t lo, line_addr_t hi);
    int n;
    n = 0;
    foreach (pending[i]) if (pending[i].line >= lo && pending[i].line < hi) n++;
    return n;
  endfunction

  function automatic int outstanding();
    return pending.size();
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_ready_o <= 1'b0;
      rsp_valid_o <= '0;
      pending.delete();
      in_flight <= '0;
    end else begin
      cycle <= cycle + 1;
      req_ready_o <= ($urandom_range(99) < ready_pct);
      if (req_valid_i && req_ready_o) begin
        automatic pending_t p;
        if (in_flight[req_i.tag]) begin
          $error("tb_tile_mem: tag %0d reused while in flight", req_i.tag);
          errors++;
        end
        in_flight[req_i.tag] <= 1'b1;
        p.line  = req_i.line;
        p.tag   = req_i.tag;
        p.due   = cycle + LATENCY + $urandom_range(JITTER);
        p.beats = 0;
        p.port  = port_of(req_i.line);
        pending.push_back(p);
        reads++;
      end
      // One beat per port and clock from any read of that port that is due, beats of different
      // reads interleaved
      rsp_valid_o <= '0;
      begin
        automatic int done_idx  [$];
        automatic int lanes = 0;
        for (int port = 0; port < AXI_PORTS; port++) begin
          automatic int due_idx[$];
          foreach (pending[i])
          if (pending[i].due <= cycle && pending[i].port == port) due_idx.push_back(i);
          if (due_idx.size() != 0) begin
            automatic int i;
            automatic logic [LINE_W-1:0] data;
            i = due_idx[$urandom_range(due_idx.size()-1)];
            data = mem_read(pending[i].line);
            lanes++;
            rsp_valid_o[port] <= 1'b1;
            rsp_o[port].tag <= pending[i].tag;
            rsp_o[port].last <= (pending[i].beats == 1);
            rsp_o[port].data <= (pending[i].beats == 1) ? data[511:256] : data[255:0];
            rsp_o[port].resp <= mem_errors.exists(
                pending[i].line
            ) ? mem_errors[pending[i].line] : AXI_OKAY;
            if (pending[i].beats == 1) begin
              in_flight[pending[i].tag] <= 1'b0;
              done_idx.push_back(i);
            end else begin
              pending[i].beats = 1;
            end
          end
        end
        if (lanes == AXI_PORTS) both_lanes++;
        // Delete from the back so that the indices stay valid
        done_idx.rsort();
        foreach (done_idx[k]) pending.delete(done_idx[k]);
      end
    end
  end

endmodule
