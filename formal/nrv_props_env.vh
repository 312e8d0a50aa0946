// Scoreboard proof environment

// Hold the watched stream tag and column after the first cycle. Free inputs stand in for
// anyconst, which the slang frontend does not keep.
reg watch_tag_reg;
reg [6:0] watch_col_reg;

always @(posedge clk) begin
  watch_tag_reg <= watch_tag;
  watch_col_reg <= watch_col;
end

// Reset in the first cycle only
reg init_reg = 1'b1;
always @(posedge clk) init_reg <= 1'b0;
always @* assume (rst_n == !init_reg);
always @* assume (watch_col < COLS);
always @* if (!init_reg) assume ((watch_tag == watch_tag_reg) && (watch_col == watch_col_reg));

// Pool grants of each half only answer that half's request, as the iteration pool does
wire [1:0] pool_req_valid;
reg  [1:0] pool_open_reg;

genvar pool_half;
generate
  for (pool_half = 0; pool_half < 2; pool_half = pool_half + 1) begin : g_pool_env
    always @(posedge clk) begin
      if (!rst_n) pool_open_reg[pool_half] <= 1'b0;
      else if (pool_grant_valid[pool_half]) pool_open_reg[pool_half] <= 1'b0;
      else if (pool_req_valid[pool_half] && pool_req_ready[pool_half])
        pool_open_reg[pool_half] <= 1'b1;
    end

    always @* begin
      if (pool_grant_valid[pool_half]) begin
        assume (pool_open_reg[pool_half] || (pool_req_valid[pool_half] && pool_req_ready[pool_half]));
      end
    end
  end
endgenerate

// Input buffer of each half: a code block loads in one or more beats into a free half, is held
// from the cycle after its last beat and leaves on its release. Its parameters are taken from the
// free fields below on the first beat: graph, one of two lifting sizes, one of two rings, early
// termination and pool enables, maximum iterations and cap up to 3, and skip_thr 0 or 4.
localparam [1:0] IB_IDLE = 2'd0;
localparam [1:0] IB_LOAD = 2'd1;
localparam [1:0] IB_DRAIN = 2'd2;
localparam [1:0] IB_HELD = 2'd3;

wire [1:0] ib_release;
reg [1:0] ib_state_reg[0:1];
reg [`NRV_CBP_W-1:0] ib_params_reg[0:1];
reg loading_reg;
reg loading_half_reg;

reg [`NRV_CBP_W-1:0] load_params;
always @* begin
  load_params = {`NRV_CBP_W{1'b0}};
  load_params[`NRV_CBP_BG2] = load_bg2;
  load_params[`NRV_CBP_ZC] = load_zc_sel ? 9'd16 : 9'd8;
  load_params[`NRV_CBP_MAX_ITER] = {3'd0, load_max_iter};
  load_params[`NRV_CBP_ITER_CAP] = {3'd0, load_cap};
  load_params[`NRV_CBP_ET_EN] = load_et;
  load_params[`NRV_CBP_POOL_EN] = load_pool;
`ifdef NRV_SKIP_OFF
  load_params[`NRV_CBP_SKIP_THR] = 5'd0;
`else
  load_params[`NRV_CBP_SKIP_THR] = load_skip ? 5'd4 : 5'd0;
`endif
  load_params[`NRV_CBP_RING] = {2'd0, load_ring};
end

wire [1:0] half_ready = {
  (ib_state_reg[1] == IB_IDLE) || (ib_state_reg[1] == IB_LOAD),
  (ib_state_reg[0] == IB_IDLE) || (ib_state_reg[0] == IB_LOAD)
};
wire s_load_ready = half_ready[load_half];
wire load_take = load_valid && s_load_ready;

// One code block loads at a time and keeps its half
always @* if (loading_reg) assume (load_half == loading_half_reg);

always @(posedge clk) begin
  if (!rst_n) begin
    loading_reg <= 1'b0;
  end else if (load_take) begin
    loading_reg      <= !load_last;
    loading_half_reg <= load_half;
  end
end

genvar ib_half;
generate
  for (ib_half = 0; ib_half < 2; ib_half = ib_half + 1) begin : g_ib_env
    wire take = load_take && (load_half == ib_half);

    always @(posedge clk) begin
      if (!rst_n) begin
        ib_state_reg[ib_half] <= IB_IDLE;
      end else begin
        case (ib_state_reg[ib_half])
          IB_IDLE:  if (take) ib_state_reg[ib_half] <= load_last ? IB_DRAIN : IB_LOAD;
          IB_LOAD:  if (take && load_last) ib_state_reg[ib_half] <= IB_DRAIN;
          IB_DRAIN: ib_state_reg[ib_half] <= IB_HELD;
          default:  if (ib_release[ib_half]) ib_state_reg[ib_half] <= IB_IDLE;
        endcase
      end
    end

    always @(posedge clk) begin
      if (take && (ib_state_reg[ib_half] == IB_IDLE)) ib_params_reg[ib_half] <= load_params;
    end
  end
endgenerate

wire [1:0] ib_valid = {ib_state_reg[1] == IB_HELD, ib_state_reg[0] == IB_HELD};
wire [2*`NRV_CBP_W-1:0] ib_params = {ib_params_reg[1], ib_params_reg[0]};
wire [`NRV_RING_W-1:0] abort_ring = {2'd0, abort_ring_sel};
