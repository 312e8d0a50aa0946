// Decoder check-node lane

`include "nrv_defs.vh"

module nrv_dec_cnu #(
    parameter POS_W = 5,
    parameter MIN_WORD_W = 15,
    parameter QBUF_W = 10
) (
    input  wire                   clk,
    // Old check-node state, read from the minimum memory for the first edge of a layer
    input  wire                   r2_old_load,
    input  wire [ MIN_WORD_W-1:0] r2_old_word,
    input  wire [      POS_W-1:0] r2_pos,
    input  wire                   r1_sign,
    // Read phase
    input  wire [`NRV_POST_W-1:0] r4_post,
    input  wire                   r5_valid,
    input  wire                   r5_first,
    input  wire                   r5_last,
    input  wire [      POS_W-1:0] r5_pos,
    input  wire [            3:0] r5_offset,
    input  wire [            3:0] r5_offset_up,
    input  wire [            3:0] r5_offset_down,
    input  wire                   r5_fin_sel,
    input  wire                   r5_deg1,
    input  wire [`NRV_SKIP_W-1:0] r5_skip_thr,
    output wire [     QBUF_W-1:0] r5_qword,
    output wire                   r5_parity_next,
    output wire                   r5_low_next,
    // Write phase
    input  wire [     QBUF_W-1:0] w_qword,
    input  wire [      POS_W-1:0] w_pos,
    input  wire                   w_fin_sel,
    output wire [`NRV_POST_W-1:0] wb_post,
    output wire                   wb_rsign,
    output wire                   w_changed,
    // Minimum memory write
    input  wire                   min_fin_sel,
    output wire [ MIN_WORD_W-1:0] min_word
);

  localparam MAG_W = `NRV_MAG_W;
  localparam POST_W = `NRV_POST_W;
  localparam FIN_W = MIN_WORD_W + 1;
  localparam [MAG_W-1:0] MAG_MAX = 5'd31;
  localparam signed [POST_W+1:0] POST_MAX = 255;
  localparam signed [POST_W+1:0] POST_MIN = -255;
  localparam signed [POST_W+1:0] MAG_LIMIT = 31;

  function [MAG_W-1:0] sub_floor;
    input [MAG_W-1:0] value;
    input [3:0] offset;
    begin
      sub_floor = (value > {1'b0, offset}) ? value - {1'b0, offset} : {MAG_W{1'b0}};
    end
  endfunction

  // Old state of the layer being read. The first edge takes it straight from the memory, which
  // returns it in that edge's cycle, and the later edges from the register.
  reg  [MIN_WORD_W-1:0] old_reg;
  wire [MIN_WORD_W-1:0] old_now = r2_old_load ? r2_old_word : old_reg;
  wire [     MAG_W-1:0] old_min1 = old_now[MAG_W-1:0];
  wire [     MAG_W-1:0] old_min2 = old_now[2*MAG_W-1:MAG_W];
  wire [     POS_W-1:0] old_index = old_now[MIN_WORD_W-1:2*MAG_W];

  always @(posedge clk) begin
    if (r2_old_load) old_reg <= r2_old_word;
  end

  // Select old message magnitude
  reg [MAG_W-1:0] r3_mag_reg;
  reg [MAG_W-1:0] r4_mag_reg;
  reg             r2_sign_reg;
  reg             r3_sign_reg;
  reg             r4_sign_reg;

  always @(posedge clk) begin
    r2_sign_reg <= r1_sign;
    r3_sign_reg <= r2_sign_reg;
    r4_sign_reg <= r3_sign_reg;
    r3_mag_reg  <= (old_index == r2_pos) ? old_min2 : old_min1;
    r4_mag_reg  <= r3_mag_reg;
  end

  // Form Q = P - R_old with both signs of the sum in parallel
  wire signed [POST_W+1:0] post_ext = {{2{r4_post[POST_W-1]}}, r4_post};
  wire signed [POST_W+1:0] old_ext = {{(POST_W + 2 - MAG_W) {1'b0}}, r4_mag_reg};
  wire signed [POST_W+1:0] diff_add = post_ext + old_ext;
  wire signed [POST_W+1:0] diff_sub = post_ext - old_ext;
  wire signed [POST_W+1:0] negdiff_add = old_ext - post_ext;
  wire signed [POST_W+1:0] negdiff_sub = -old_ext - post_ext;
  wire signed [POST_W+1:0] diff = r4_sign_reg ? diff_add : diff_sub;
  wire signed [POST_W+1:0] negdiff = r4_sign_reg ? negdiff_sub : negdiff_add;
  wire diff_neg = diff[POST_W+1];
  wire signed [POST_W+1:0] diff_abs = diff_neg ? negdiff : diff;
  wire [POST_W-1:0] q_sat = (diff > POST_MAX) ? POST_MAX[POST_W-1:0] :
      (diff < POST_MIN) ? POST_MIN[POST_W-1:0] : diff[POST_W-1:0];
  wire [MAG_W-1:0] q_mag = (diff_abs > MAG_LIMIT) ? MAG_MAX : diff_abs[MAG_W-1:0];

  reg [POST_W-1:0] r5_q_reg;
  reg [MAG_W-1:0] r5_mag_reg;
  reg r5_qsign_reg;
  reg r5_psign_reg;

  always @(posedge clk) begin
    r5_q_reg     <= q_sat;
    r5_mag_reg   <= q_mag;
    r5_qsign_reg <= diff_neg;
    r5_psign_reg <= r4_post[POST_W-1];
  end

  assign r5_qword = {r5_psign_reg, r5_q_reg};

  // Update the serial check node. Raw magnitudes are compared and the offset ones are carried
  // alongside, so the write phase needs no subtraction after the last edge.
  reg [MAG_W-1:0] min1_reg;
  reg [MAG_W-1:0] min2_reg;
  reg [MAG_W-1:0] min1_off_reg;
  reg [MAG_W-1:0] min2_off_reg;
  reg [POS_W-1:0] index_reg;
  reg sign_xor_reg;
  reg parity_reg;

  wire [MAG_W-1:0] mag_off = sub_floor(r5_mag_reg, r5_offset);
  wire [MAG_W-1:0] max_off = MAG_MAX - {1'b0, r5_offset};
  wire below1 = r5_mag_reg < min1_reg;
  wire below2 = r5_mag_reg < min2_reg;

  reg [MAG_W-1:0] min1_next;
  reg [MAG_W-1:0] min2_next;
  reg [MAG_W-1:0] min1_off_next;
  reg [MAG_W-1:0] min2_off_next;
  reg [POS_W-1:0] index_next;
  reg sign_xor_next;
  reg parity_next;

  always @(*) begin
    if (r5_first) begin
      min1_next     = r5_mag_reg;
      min1_off_next = mag_off;
      min2_next     = MAG_MAX;
      min2_off_next = max_off;
      index_next    = r5_pos;
      sign_xor_next = r5_qsign_reg;
      parity_next   = r5_psign_reg;
    end else begin
      min1_next     = below1 ? r5_mag_reg : min1_reg;
      min1_off_next = below1 ? mag_off : min1_off_reg;
      min2_next     = below1 ? min1_reg : (below2 ? r5_mag_reg : min2_reg);
      min2_off_next = below1 ? min1_off_reg : (below2 ? mag_off : min2_off_reg);
      index_next    = below1 ? r5_pos : index_reg;
      sign_xor_next = sign_xor_reg ^ r5_qsign_reg;
      parity_next   = parity_reg ^ r5_psign_reg;
    end
  end

  always @(posedge clk) begin
    if (r5_valid) begin
      min1_reg     <= min1_next;
      min2_reg     <= min2_next;
      min1_off_reg <= min1_off_next;
      min2_off_reg <= min2_off_next;
      index_reg    <= index_next;
      sign_xor_reg <= sign_xor_next;
      parity_reg   <= parity_next;
    end
  end

  assign r5_parity_next = parity_next;

  // Track a magnitude below the skip threshold. The registered magnitude is compared with the
  // registered threshold beside the minimum compares, and the degree-one edge is left out.
  reg  low_reg;
  wire low_edge = !r5_deg1 && (r5_mag_reg < r5_skip_thr);
  wire low_next = (r5_first ? 1'b0 : low_reg) | low_edge;

  always @(posedge clk) begin
    if (r5_valid) low_reg <= low_next;
  end

  assign r5_low_next = low_next;

  // Correct the min1 offset by the gap to min2. The gap and both corrected minima are formed
  // beside the compares, so the final select adds only a few gates.
  wire [MAG_W-1:0] gap_new_min1 = min1_reg - r5_mag_reg;
  wire [MAG_W-1:0] gap_new_min2 = r5_mag_reg - min1_reg;
  wire [MAG_W-1:0] gap_kept = min2_reg - min1_reg;
  wire [MAG_W-1:0] gap_next = below1 ? gap_new_min1 : below2 ? gap_new_min2 : gap_kept;
  wire min2_full = r5_first || (below1 ? (min1_reg == MAG_MAX) : !below2 && (min2_reg == MAG_MAX));
  wire raise = !min2_full && (gap_next == {MAG_W{1'b0}});
  wire lower = !min2_full && (gap_next >= 5'd4) && (gap_next <= 5'd11);

  wire [MAG_W-1:0] min1_up = below1 ? sub_floor(r5_mag_reg, r5_offset_up) : sub_floor(min1_reg, r5_offset_up);
  wire [MAG_W-1:0] min1_down = below1 ? sub_floor(r5_mag_reg, r5_offset_down) :
      sub_floor(min1_reg, r5_offset_down);
  wire [MAG_W-1:0] min1_fin = raise ? min1_up : lower ? min1_down : min1_off_next;

  // Finalized states of the two layers waiting for or in their write phase
  reg  [FIN_W-1:0] fin0_reg;
  reg  [FIN_W-1:0] fin1_reg;
  wire [FIN_W-1:0] fin_next = {sign_xor_next, index_next, min2_off_next, min1_fin};

  always @(posedge clk) begin
    if (r5_valid && r5_last && !r5_fin_sel) fin0_reg <= fin_next;
    if (r5_valid && r5_last && r5_fin_sel) fin1_reg <= fin_next;
  end

  assign min_word = min_fin_sel ? fin1_reg[MIN_WORD_W-1:0] : fin0_reg[MIN_WORD_W-1:0];

  // Form P_new = Q + R_new
  wire [FIN_W-1:0] fin = w_fin_sel ? fin1_reg : fin0_reg;
  wire [MAG_W-1:0] fin_min1 = fin[MAG_W-1:0];
  wire [MAG_W-1:0] fin_min2 = fin[2*MAG_W-1:MAG_W];
  wire [POS_W-1:0] fin_index = fin[MIN_WORD_W-1:2*MAG_W];
  wire fin_sign = fin[FIN_W-1];

  wire [MAG_W-1:0] new_mag = (fin_index == w_pos) ? fin_min2 : fin_min1;
  wire w_qsign = w_qword[POST_W-1];
  wire new_sign = fin_sign ^ w_qsign;
  wire signed [POST_W+1:0] q_ext = {{2{w_qword[POST_W-1]}}, w_qword[POST_W-1:0]};
  wire signed [POST_W+1:0] new_ext = {{(POST_W + 2 - MAG_W) {1'b0}}, new_mag};
  wire signed [POST_W+1:0] sum_add = q_ext + new_ext;
  wire signed [POST_W+1:0] sum_sub = q_ext - new_ext;
  wire signed [POST_W+1:0] sum = new_sign ? sum_sub : sum_add;
  wire [POST_W-1:0] post_sat = (sum > POST_MAX) ? POST_MAX[POST_W-1:0] :
      (sum < POST_MIN) ? POST_MIN[POST_W-1:0] : sum[POST_W-1:0];

  reg [POST_W-1:0] wb_post_reg;
  reg wb_rsign_reg;

  always @(posedge clk) begin
    wb_post_reg  <= post_sat;
    wb_rsign_reg <= new_sign;
  end

  assign wb_post   = wb_post_reg;
  assign wb_rsign  = wb_rsign_reg;
  assign w_changed = sum[POST_W+1] ^ w_qword[POST_W];

endmodule
