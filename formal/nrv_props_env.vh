// Scoreboard proof environment

// Hold the watched slot and column after the first cycle. Free inputs stand in for anyconst,
// which the slang frontend does not keep.
reg watch_slot_reg;
reg [6:0] watch_col_reg;

always @(posedge clk) begin
  watch_slot_reg <= watch_slot;
  watch_col_reg  <= watch_col;
end

// Reset in the first cycle only
reg init_reg = 1'b1;
always @(posedge clk) init_reg <= 1'b0;
always @* assume (rst_n == !init_reg);
always @* assume (watch_col < COLS);
always @* if (!init_reg) assume ((watch_slot == watch_slot_reg) && (watch_col == watch_col_reg));

// Pool grants only answer a request, as the iteration pool does
wire pool_req_valid;
reg  pool_open_reg;

always @(posedge clk) begin
  if (!rst_n) pool_open_reg <= 1'b0;
  else if (pool_grant_valid) pool_open_reg <= 1'b0;
  else if (pool_req_valid && pool_req_ready) pool_open_reg <= 1'b1;
end

always @* begin
  if (pool_grant_valid) assume (pool_open_reg || (pool_req_valid && pool_req_ready));
end
