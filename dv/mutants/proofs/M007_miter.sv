// Clean and mutated memory switch side by side, from reset

module M007_miter
  import dm_tbr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input reg_cfg_t cfg_i,

    input logic        cmd_rd_req_valid_i,
    input mem_rd_req_t cmd_rd_req_i,
    input logic        list_wr_req_valid_i,
    input mem_wr_req_t list_wr_req_i,
    input logic        fetch_rd_req_valid_i,
    input mem_rd_req_t fetch_rd_req_i,
    input logic        load_rd_req_valid_i,
    input mem_rd_req_t load_rd_req_i,
    input logic        store_wr_req_valid_i,
    input mem_wr_req_t store_wr_req_i,

    input logic   [AXI_PORTS-1:0] aw_ready_i,
    input logic   [AXI_PORTS-1:0] w_ready_i,
    input logic   [AXI_PORTS-1:0] b_valid_i,
    input axi_b_t [AXI_PORTS-1:0] b_i,
    input logic   [AXI_PORTS-1:0] ar_ready_i,
    input logic   [AXI_PORTS-1:0] r_valid_i,
    input axi_r_t [AXI_PORTS-1:0] r_i
);

  typedef struct packed {
    logic                        cmd_rd_req_ready;
    logic                        cmd_rd_rsp_valid;
    mem_rd_rsp_t                 cmd_rd_rsp;
    logic                        list_wr_req_ready;
    logic                        list_wr_rsp_valid;
    mem_wr_rsp_t                 list_wr_rsp;
    logic                        fetch_rd_req_ready;
    logic        [AXI_PORTS-1:0] fetch_rd_rsp_valid;
    mem_rd_rsp_t [AXI_PORTS-1:0] fetch_rd_rsp;
    logic                        load_rd_req_ready;
    logic                        load_rd_rsp_valid;
    mem_rd_rsp_t                 load_rd_rsp;
    logic                        store_wr_req_ready;
    logic                        store_wr_rsp_valid;
    mem_wr_rsp_t                 store_wr_rsp;
    logic        [AXI_PORTS-1:0] aw_valid;
    axi_ax_t     [AXI_PORTS-1:0] aw;
    logic        [AXI_PORTS-1:0] w_valid;
    axi_w_t      [AXI_PORTS-1:0] w;
    logic        [AXI_PORTS-1:0] b_ready;
    logic        [AXI_PORTS-1:0] ar_valid;
    axi_ax_t     [AXI_PORTS-1:0] ar;
    logic        [AXI_PORTS-1:0] r_ready;
    logic                        axi_error_valid;
    axi_error_t                  axi_error;
    logic                        busy;
  } outputs_t;

  outputs_t clean, mutant;

  // Reset in the first clock
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n = rst_ni && started_q;

  // Both copies
  dm_mem_switch u_clean (
      .clk_i, .rst_ni(rst_n), .cfg_i,
      .cmd_rd_req_valid_i, .cmd_rd_req_ready_o(clean.cmd_rd_req_ready), .cmd_rd_req_i,
      .cmd_rd_rsp_valid_o(clean.cmd_rd_rsp_valid), .cmd_rd_rsp_o(clean.cmd_rd_rsp),
      .list_wr_req_valid_i, .list_wr_req_ready_o(clean.list_wr_req_ready), .list_wr_req_i,
      .list_wr_rsp_valid_o(clean.list_wr_rsp_valid), .list_wr_rsp_o(clean.list_wr_rsp),
      .fetch_rd_req_valid_i, .fetch_rd_req_ready_o(clean.fetch_rd_req_ready), .fetch_rd_req_i,
      .fetch_rd_rsp_valid_o(clean.fetch_rd_rsp_valid), .fetch_rd_rsp_o(clean.fetch_rd_rsp),
      .load_rd_req_valid_i, .load_rd_req_ready_o(clean.load_rd_req_ready), .load_rd_req_i,
      .load_rd_rsp_valid_o(clean.load_rd_rsp_valid), .load_rd_rsp_o(clean.load_rd_rsp),
      .store_wr_req_valid_i, .store_wr_req_ready_o(clean.store_wr_req_ready), .store_wr_req_i,
      .store_wr_rsp_valid_o(clean.store_wr_rsp_valid), .store_wr_rsp_o(clean.store_wr_rsp),
      .aw_valid_o(clean.aw_valid), .aw_ready_i, .aw_o(clean.aw),
      .w_valid_o(clean.w_valid), .w_ready_i, .w_o(clean.w),
      .b_valid_i, .b_ready_o(clean.b_ready), .b_i,
      .ar_valid_o(clean.ar_valid), .ar_ready_i, .ar_o(clean.ar),
      .r_valid_i, .r_ready_o(clean.r_ready), .r_i,
      .axi_error_valid_o(clean.axi_error_valid), .axi_error_o(clean.axi_error),
      .busy_o(clean.busy)
  );

  dm_mem_switch u_mutant (
      .clk_i, .rst_ni(rst_n), .cfg_i,
      .cmd_rd_req_valid_i, .cmd_rd_req_ready_o(mutant.cmd_rd_req_ready), .cmd_rd_req_i,
      .cmd_rd_rsp_valid_o(mutant.cmd_rd_rsp_valid), .cmd_rd_rsp_o(mutant.cmd_rd_rsp),
      .list_wr_req_valid_i, .list_wr_req_ready_o(mutant.list_wr_req_ready), .list_wr_req_i,
      .list_wr_rsp_valid_o(mutant.list_wr_rsp_valid), .list_wr_rsp_o(mutant.list_wr_rsp),
      .fetch_rd_req_valid_i, .fetch_rd_req_ready_o(mutant.fetch_rd_req_ready), .fetch_rd_req_i,
      .fetch_rd_rsp_valid_o(mutant.fetch_rd_rsp_valid), .fetch_rd_rsp_o(mutant.fetch_rd_rsp),
      .load_rd_req_valid_i, .load_rd_req_ready_o(mutant.load_rd_req_ready), .load_rd_req_i,
      .load_rd_rsp_valid_o(mutant.load_rd_rsp_valid), .load_rd_rsp_o(mutant.load_rd_rsp),
      .store_wr_req_valid_i, .store_wr_req_ready_o(mutant.store_wr_req_ready), .store_wr_req_i,
      .store_wr_rsp_valid_o(mutant.store_wr_rsp_valid), .store_wr_rsp_o(mutant.store_wr_rsp),
      .aw_valid_o(mutant.aw_valid), .aw_ready_i, .aw_o(mutant.aw),
      .w_valid_o(mutant.w_valid), .w_ready_i, .w_o(mutant.w),
      .b_valid_i, .b_ready_o(mutant.b_ready), .b_i,
      .ar_valid_o(mutant.ar_valid), .ar_ready_i, .ar_o(mutant.ar),
      .r_valid_i, .r_ready_o(mutant.r_ready), .r_i,
      .axi_error_valid_o(mutant.axi_error_valid), .axi_error_o(mutant.axi_error),
      .busy_o(mutant.busy)
  );

  // RAM wrappers are cut out, and the job ties the mutated copy's read data to the clean
  // copy's, so both copies must send each RAM the same writes and reads
  logic [NUM_CLIENTS-1:0] table_same;
  logic [  AXI_PORTS-1:0] queue_same;
  logic                   table_read_same;

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : gen_table
    assign table_same[c] =
        {u_clean.table_write[c], u_clean.table_tag[c], u_clean.table_line[c]} ==
        {u_mutant.table_write[c], u_mutant.table_tag[c], u_mutant.table_line[c]};
  end

  for (genvar p = 0; p < AXI_PORTS; p++) begin : gen_port
    assign queue_same[p] =
        {u_clean.gen_port[p].u_r_queue.ram_write, u_clean.gen_port[p].u_r_queue.wr_ptr_q,
         u_clean.gen_port[p].u_r_queue.in_data_i, u_clean.gen_port[p].u_r_queue.ram_read,
         u_clean.gen_port[p].u_r_queue.rd_ptr_q, u_clean.gen_port[p].u_b_queue.ram_write,
         u_clean.gen_port[p].u_b_queue.wr_ptr_q, u_clean.gen_port[p].u_b_queue.in_data_i,
         u_clean.gen_port[p].u_b_queue.ram_read, u_clean.gen_port[p].u_b_queue.rd_ptr_q} ==
        {u_mutant.gen_port[p].u_r_queue.ram_write, u_mutant.gen_port[p].u_r_queue.wr_ptr_q,
         u_mutant.gen_port[p].u_r_queue.in_data_i, u_mutant.gen_port[p].u_r_queue.ram_read,
         u_mutant.gen_port[p].u_r_queue.rd_ptr_q, u_mutant.gen_port[p].u_b_queue.ram_write,
         u_mutant.gen_port[p].u_b_queue.wr_ptr_q, u_mutant.gen_port[p].u_b_queue.in_data_i,
         u_mutant.gen_port[p].u_b_queue.ram_read, u_mutant.gen_port[p].u_b_queue.rd_ptr_q};
  end

  // Every table read comes from the first error stage
  assign table_read_same =
      {u_clean.e1_valid_q, u_clean.e1_id_q} == {u_mutant.e1_valid_q, u_mutant.e1_id_q};

  // Lemma on the clean copy
  M007_lemma u_lemma (.rst_ni(rst_n));

  // A lone full error stage is where the faulty busy term differs
  always_comb begin
    if (started_q) begin
`ifndef LEMMA
      assert ((clean == mutant) && (&table_same) && (&queue_same) && table_read_same);
`endif
      cover (rst_n && (u_clean.e1_valid_q != u_clean.e2_valid_q));
    end
  end

endmodule

config M007_config;
  design work.M007_miter;
  default liblist work;
  instance M007_miter.u_mutant liblist mutant work;
endconfig
