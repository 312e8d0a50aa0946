// Reassembly ordering proof harness

`include "nrv_defs.vh"

module nrv_reassembly_props (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   env_start,
    input wire                   env_push,
    input wire                   env_marker,
    input wire                   env_core,
    input wire                   env_half,
    input wire [`NRV_RING_W-1:0] env_ring,
    input wire                   env_multi,
    input wire [            1:0] hd_offer,
    input wire [            1:0] hd_aborted,
    input wire [            1:0] hd_converged,
    input wire [  `NRV_HD_W-1:0] hd_data,
    input wire                   req_ready,
    input wire                   wr_ready,
    input wire                   resp_offer,
    input wire                   resp_err,
    input wire                   cpl_ready,
    input wire                   abort_valid,
    input wire [`NRV_RING_W-1:0] abort_ring
);

  localparam ORDER_W = 23;
  localparam INFO_W = 216;
  localparam ORDER_DEPTH = 4;
  localparam MAX_BLOCKS = 2;
  localparam CORE_DEPTH = 4;
  localparam BOUND = 24;

  // Runs with every peer always ready check the progress bound
  (* anyconst *)reg fair;

  // Reset in the first cycle only
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @* assume (rst_n == !init_reg);
  always @*
    if (fair)
      assume ((hd_offer == 2'b11) && req_ready && wr_ready && resp_offer && cpl_ready);

  // Dispatcher stand-in: job information first, then block entries and one marker
  reg job_open_reg;
  reg [1:0] job_blocks_reg;
  reg [3:0] job_num_reg;

  wire order_s_ready;
  wire order_valid;
  wire order_ready;
  wire [ORDER_W-1:0] order_data;
  wire info_s_ready;
  wire info_valid;
  wire info_ready;
  wire [INFO_W-1:0] info_data;
  wire [1:0] info_level;
  wire [1:0] core_room;

  wire info_push = !job_open_reg && env_start && info_s_ready;
  wire marker_push = job_open_reg && env_push && env_marker && order_s_ready;
  wire block_push = job_open_reg && env_push && !env_marker && order_s_ready && (job_blocks_reg < MAX_BLOCKS) &&
                    core_room[env_core];

  wire [ORDER_W-1:0] block_entry = {20'd0, env_half, env_core, 1'b0};
  wire [ORDER_W-1:0] marker_entry = {7'd0, job_blocks_reg, 4'd0, 8'd0, 1'b0, 1'b1};

  // One-beat code blocks (K' of 40 bits) and three payload bytes
  reg [INFO_W-1:0] info_entry;
  always @* begin
    info_entry = {INFO_W{1'b0}};
    info_entry[3:0] = job_num_reg;
    info_entry[19:16] = `NRV_OP_DECODE;
    info_entry[22:20] = env_ring;
    info_entry[26:23] = job_num_reg;
    info_entry[129:110] = 20'd24;
    info_entry[136:130] = env_multi ? 7'd2 : 7'd1;
    info_entry[151:138] = 14'd40;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      job_open_reg   <= 1'b0;
      job_blocks_reg <= 2'd0;
      job_num_reg    <= 4'd0;
    end else begin
      if (info_push) begin
        job_open_reg   <= 1'b1;
        job_blocks_reg <= 2'd0;
      end
      if (block_push) job_blocks_reg <= job_blocks_reg + 2'd1;
      if (marker_push) begin
        job_open_reg <= 1'b0;
        job_num_reg  <= job_num_reg + 4'd1;
      end
    end
  end

  // Order FIFO of the dispatcher stand-in, with the dispatch number of each code block beside
  // its entry
  localparam SEQ_W = 3;

  reg [ORDER_W-1:0] order_mem_reg[0:ORDER_DEPTH-1];
  reg [SEQ_W-1:0] order_seq_reg[0:ORDER_DEPTH-1];
  reg [1:0] order_rd_reg;
  reg [1:0] order_wr_reg;
  reg [2:0] order_count_reg;
  reg [SEQ_W-1:0] dispatch_seq_reg;

  wire order_push = marker_push || block_push;
  wire order_pop = order_valid && order_ready;

  assign order_s_ready = (order_count_reg != ORDER_DEPTH);
  assign order_valid = (order_count_reg != 3'd0);
  assign order_data = order_mem_reg[order_rd_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      order_rd_reg     <= 2'd0;
      order_wr_reg     <= 2'd0;
      order_count_reg  <= 3'd0;
      dispatch_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      if (order_push) order_wr_reg <= order_wr_reg + 2'd1;
      if (order_pop) order_rd_reg <= order_rd_reg + 2'd1;
      order_count_reg <= order_count_reg + {2'd0, order_push} - {2'd0, order_pop};
      if (block_push) dispatch_seq_reg <= dispatch_seq_reg + 1'b1;
    end
    if (order_push) begin
      order_mem_reg[order_wr_reg] <= marker_push ? marker_entry : block_entry;
      order_seq_reg[order_wr_reg] <= dispatch_seq_reg;
    end
  end

  nrv_fifo #(
      .WIDTH (INFO_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_info (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(info_push),
      .s_ready(info_s_ready),
      .s_data (info_entry),
      .m_valid(info_valid),
      .m_ready(info_ready),
      .m_data (info_data),
      .level  (info_level)
  );

  // Core stand-ins keep their code blocks in load order, each with its half and its dispatch
  // number, and return them in that order with the half on the stream
  reg [2:0] core_count_reg[0:1];
  reg [1:0] core_rd_reg[0:1];
  reg [1:0] core_wr_reg[0:1];
  reg [CORE_DEPTH-1:0] core_half_reg[0:1];
  reg [SEQ_W-1:0] core_seq_reg[0:1][0:CORE_DEPTH-1];
  reg [1:0] hd_valid_reg;
  reg [1:0] hd_aborted_reg;
  reg [1:0] hd_converged_reg;

  wire [1:0] hd_valid = hd_valid_reg;
  wire [1:0] hd_ready;
  wire [1:0] hd_half = {core_half_reg[1][core_rd_reg[1]], core_half_reg[0][core_rd_reg[0]]};
  wire [SEQ_W-1:0] hd_seq[0:1];
  wire [`NRV_CBR_W-1:0] hd_result[0:1];

  assign core_room = {core_count_reg[1] != CORE_DEPTH, core_count_reg[0] != CORE_DEPTH};
  assign hd_seq[0] = core_seq_reg[0][core_rd_reg[0]];
  assign hd_seq[1] = core_seq_reg[1][core_rd_reg[1]];
  assign hd_result[0] = {16'd0, hd_aborted_reg[0], hd_converged_reg[0], 5'd3};
  assign hd_result[1] = {16'd0, hd_aborted_reg[1], hd_converged_reg[1], 5'd3};

  integer core;
  always @(posedge clk) begin
    for (core = 0; core < 2; core = core + 1) begin
      if (!rst_n) begin
        core_count_reg[core]   <= 3'd0;
        core_rd_reg[core]      <= 2'd0;
        core_wr_reg[core]      <= 2'd0;
        hd_valid_reg[core]     <= 1'b0;
        hd_aborted_reg[core]   <= 1'b0;
        hd_converged_reg[core] <= 1'b0;
      end else begin
        core_count_reg[core] <= core_count_reg[core] +
            {2'd0, block_push && (env_core == core)} - {2'd0, hd_valid_reg[core] && hd_ready[core]};
        if (block_push && (env_core == core)) core_wr_reg[core] <= core_wr_reg[core] + 2'd1;
        if (hd_valid_reg[core] && hd_ready[core]) begin
          core_rd_reg[core]  <= core_rd_reg[core] + 2'd1;
          hd_valid_reg[core] <= 1'b0;
        end else if (!hd_valid_reg[core] && (core_count_reg[core] != 3'd0) && hd_offer[core]) begin
          hd_valid_reg[core]     <= 1'b1;
          hd_aborted_reg[core]   <= hd_aborted[core];
          hd_converged_reg[core] <= hd_converged[core];
        end
      end
      if (block_push && (env_core == core)) begin
        core_half_reg[core][core_wr_reg[core]] <= env_half;
        core_seq_reg[core][core_wr_reg[core]]  <= dispatch_seq_reg;
      end
    end
  end

  // Output writes and their responses
  wire req_valid;
  wire wr_valid;
  wire wr_last;
  wire resp_ready;
  wire cpl_valid;
  wire [`NRV_CPL_W-1:0] cpl_record;
  reg [2:0] resp_owed_reg;
  reg resp_valid_reg;
  reg resp_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_owed_reg  <= 3'd0;
      resp_valid_reg <= 1'b0;
      resp_err_reg   <= 1'b0;
    end else begin
      resp_owed_reg <= resp_owed_reg + {2'd0, wr_valid && wr_ready && wr_last} - {2'd0, resp_valid_reg && resp_ready};
      if (resp_valid_reg && resp_ready) resp_valid_reg <= 1'b0;
      else if (!resp_valid_reg && (resp_owed_reg != 3'd0) && resp_offer) begin
        resp_valid_reg <= 1'b1;
        resp_err_reg   <= resp_err;
      end
    end
  end

  nrv_reassembly #(
      .ORDER_W(ORDER_W),
      .INFO_W (INFO_W)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_order_valid      (order_valid),
      .s_order_ready      (order_ready),
      .s_order_data       (order_data),
      .s_info_valid       (info_valid),
      .s_info_ready       (info_ready),
      .s_info_data        (info_data),
      .job_taken_valid    (info_push),
      .job_taken_ring     (env_ring),
      .abort_valid        (abort_valid),
      .abort_ring         (abort_ring),
      .s_hd0_valid        (hd_valid[0]),
      .s_hd0_ready        (hd_ready[0]),
      .s_hd0_data         (hd_data),
      .s_hd0_last         (1'b1),
      .s_hd0_result       (hd_result[0]),
      .s_hd0_half         (hd_half[0]),
      .s_hd1_valid        (hd_valid[1]),
      .s_hd1_ready        (hd_ready[1]),
      .s_hd1_data         (hd_data),
      .s_hd1_last         (1'b1),
      .s_hd1_result       (hd_result[1]),
      .s_hd1_half         (hd_half[1]),
      .m_out_wr_req_valid (req_valid),
      .m_out_wr_req_ready (req_ready),
      .m_out_wr_req_addr  (),
      .m_out_wr_req_len   (),
      .m_out_wr_valid     (wr_valid),
      .m_out_wr_ready     (wr_ready),
      .m_out_wr_data      (),
      .m_out_wr_last      (wr_last),
      .s_out_wr_resp_valid(resp_valid_reg),
      .s_out_wr_resp_ready(resp_ready),
      .s_out_wr_resp_code ({resp_err_reg, 1'b0}),
      .m_cpl_valid        (cpl_valid),
      .m_cpl_ready        (cpl_ready),
      .m_cpl_record       (cpl_record)
  );

  // Retire and record counters
  reg [3:0] retire_job_reg;
  reg [1:0] retire_cb_reg;
  reg [3:0] record_job_reg;
  reg [SEQ_W-1:0] retire_seq_reg;
  reg [7:0] stall_reg;

  wire [1:0] hd_take = hd_valid & hd_ready;
  wire core_sel = hd_take[1];
  wire block_pop = order_valid && order_ready && !order_data[0];
  wire marker_pop = order_valid && order_ready && order_data[0];
  wire cpl_take = cpl_valid && cpl_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      retire_job_reg <= 4'd0;
      retire_cb_reg  <= 2'd0;
      record_job_reg <= 4'd0;
      retire_seq_reg <= {SEQ_W{1'b0}};
      stall_reg      <= 8'd0;
    end else begin
      if (hd_take != 2'b00) begin
        retire_cb_reg  <= retire_cb_reg + 2'd1;
        retire_seq_reg <= retire_seq_reg + 1'b1;
      end
      if (marker_pop) begin
        retire_job_reg <= retire_job_reg + 4'd1;
        retire_cb_reg  <= 2'd0;
      end
      if (cpl_take) record_job_reg <= record_job_reg + 4'd1;
      stall_reg <= (order_valid && !order_ready && !cpl_take) ? stall_reg + 8'd1 : 8'd0;
    end
  end

`ifdef NRV_ORDER
  // Strengthening of the order proof: the code-block entries of the order FIFO and the entries of
  // the stand-in cores are the same code blocks, in the same order per core, numbered on from the
  // next one to retire
  reg order_ok;
  reg [2:0] seen_all;
  reg [2:0] seen_core[0:1];
  reg [1:0] entry_index;
  reg [1:0] core_index;
  reg [ORDER_W-1:0] entry;
  integer position;

  always @* begin
    order_ok = 1'b1;
    seen_all = 3'd0;
    seen_core[0] = 3'd0;
    seen_core[1] = 3'd0;
    for (position = 0; position < ORDER_DEPTH; position = position + 1) begin
      entry_index = order_rd_reg + position[1:0];
      entry = order_mem_reg[entry_index];
      core_index = core_rd_reg[entry[1]] + seen_core[entry[1]][1:0];
      if ((position < order_count_reg) && !entry[0]) begin
        if (order_seq_reg[entry_index] != retire_seq_reg + seen_all) order_ok = 1'b0;
        if (core_half_reg[entry[1]][core_index] != entry[2]) order_ok = 1'b0;
        if (core_seq_reg[entry[1]][core_index] != order_seq_reg[entry_index]) order_ok = 1'b0;
        seen_core[entry[1]] = seen_core[entry[1]] + 3'd1;
        seen_all = seen_all + 3'd1;
      end
    end
    if ((core_count_reg[0] != seen_core[0]) || (core_count_reg[1] != seen_core[1])) order_ok = 1'b0;
    if (dispatch_seq_reg != retire_seq_reg + seen_all) order_ok = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
      assert (order_ok);
      assert (order_count_reg <= ORDER_DEPTH);
      assert (order_wr_reg == order_rd_reg + order_count_reg[1:0]);
      assert ((core_count_reg[0] <= CORE_DEPTH) && (core_count_reg[1] <= CORE_DEPTH));
      assert (core_wr_reg[0] == core_rd_reg[0] + core_count_reg[0][1:0]);
      assert (core_wr_reg[1] == core_rd_reg[1] + core_count_reg[1][1:0]);
      if (hd_valid_reg[0]) assert (core_count_reg[0] != 3'd0);
      if (hd_valid_reg[1]) assert (core_count_reg[1] != 3'd0);
    end
  end
`endif

  // Properties
  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
`ifdef NRV_ORDER
      // Retirement as reassembly_retire.sby proves it: one core at a time, one block per block
      // entry, from the core the entry names
      assume (hd_take != 2'b11);
      assume (block_pop == (hd_take != 2'b00));
      if (hd_take != 2'b00) assume (!order_data[0] && (order_data[1] == core_sel));

      // Every code block taken comes from the half its entry names, and code blocks retire
      // strictly in dispatch order, each exactly once
      if (hd_take != 2'b00) begin
        assert (hd_half[core_sel] == order_data[2]);
        assert (hd_seq[core_sel] == retire_seq_reg);
      end
`else
      // Each block entry retires exactly one block, from the core it names
      assert (hd_take != 2'b11);
      assert (block_pop == (hd_take != 2'b00));
      if (hd_take != 2'b00) assert (!order_data[0] && (order_data[1] == core_sel));

      // A record is never ahead of its job's marker
      if (cpl_take) assert (record_job_reg != retire_job_reg);
`ifndef NRV_RETIRE_ONLY

      // A marker closes its job only once every block of the job has retired
      if (marker_pop) assert ((retire_cb_reg == order_data[15:14]) && (order_data[20:16] == 5'd0));

      // Records leave in job order, one per job
      if (cpl_take) assert (cpl_record[3:0] == record_job_reg);

      // Progress within a bound when every peer is ready
      if (fair) assert (stall_reg < BOUND);
`endif
`endif
    end
  end

endmodule
