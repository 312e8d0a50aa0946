// Decoder input buffer

`include "nrv_defs.vh"

module nrv_dec_input #(
    parameter LANES = `NRV_LANES,
    // Lanes served by one copy of each lane-wide control register
    parameter GROUP_LANES = 16,
    // Copies of the buffer port controls, one per group of macros
    parameter PORT_COPIES = 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_load_valid,
    output wire                       s_load_ready,
    input  wire [     `NRV_CBP_W-1:0] s_load_params,
    input  wire [              511:0] s_load_llr,
    input  wire [               63:0] s_load_filler,
    input  wire                       s_load_last,
    output wire                       load_free,
    output wire                       ib_valid,
    output wire [     `NRV_CBP_W-1:0] ib_params,
    input  wire [    PORT_COPIES-1:0] ib_rd_en,
    input  wire [  PORT_COPIES*7-1:0] ib_rd_col,
    output wire [LANES*`NRV_CH_W-1:0] ib_rd_data,
    input  wire                       ib_release
);

  localparam BEAT = `NRV_LLR_PER_BEAT;
  localparam LLR_W = `NRV_LLR_W;
  localparam CH_W = `NRV_CH_W;
  localparam ZC_W = `NRV_ZC_W;
  localparam BEAT_W = BEAT * CH_W;
  localparam COL_W = LANES * CH_W;
  localparam POS_W = 6;
  localparam COL_ADDR_W = 7;
  localparam COLS_BG1 = 68;
  localparam COLS_BG2 = 52;
  localparam signed [LLR_W-1:0] CH_MAX = 31;
  localparam signed [LLR_W-1:0] CH_MIN = -31;
  localparam GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;

  localparam ST_IDLE = 2'd0;
  localparam ST_LOAD = 2'd1;
  localparam ST_DRAIN = 2'd2;
  localparam ST_HELD = 2'd3;

  reg  [           1:0] state_reg;
  reg                   ready_en_reg;
  reg  [`NRV_CBP_W-1:0] params_reg;
  reg                   beat_valid_reg;
  reg                   beat_last_reg;
  reg  [    BEAT_W-1:0] beat_data_reg;
  reg  [     POS_W-1:0] beat_pos_reg;
  reg  [      ZC_W-1:0] lane_pos_reg;
  reg  [COL_ADDR_W-1:0] col_count_reg;
  reg                   col_sel_reg;
  reg  [     COL_W-1:0] col_reg                                   [0:1];
  reg                   col_write_pend_reg;
  reg                   col_write_pend_sel_reg;
  reg  [COL_ADDR_W-1:0] col_write_pend_addr_reg;
  reg                   col_write_reg;
  reg                   col_write_sel_reg;
  reg  [COL_ADDR_W-1:0] col_write_addr_reg;

  // Quantize the incoming beat. The floor of the shift goes up by one past the half step, and
  // on the half step itself only for a positive LLR, which rounds half away from zero.
  wire [    BEAT_W-1:0] beat_quant;
  wire [           2:0] llr_shift = s_load_params[`NRV_CBP_SHIFT];
  wire [     LLR_W-1:0] half_bit;
  wire [     LLR_W-1:0] below_half;

  assign half_bit   = {{(LLR_W - 1) {1'b0}}, 1'b1} << llr_shift >> 1;
  assign below_half = half_bit - {{(LLR_W - 1) {1'b0}}, 1'b1};

  genvar index;
  generate
    for (index = 0; index < BEAT; index = index + 1) begin : g_quant
      wire signed [LLR_W-1:0] llr = s_load_llr[index*LLR_W+:LLR_W];
      wire signed [LLR_W-1:0] truncated = llr >>> llr_shift;
      wire round_up = |(llr & half_bit) && (!llr[LLR_W-1] || |(llr & below_half));
      wire signed [LLR_W-1:0] scaled = truncated + {{(LLR_W - 1) {1'b0}}, round_up};
      wire [CH_W-1:0] clipped = (scaled > CH_MAX) ? CH_MAX[CH_W-1:0] :
          (scaled < CH_MIN) ? CH_MIN[CH_W-1:0] : scaled[CH_W-1:0];
      assign beat_quant[index*CH_W+:CH_W] = s_load_filler[index] ? CH_MAX[CH_W-1:0] : clipped;
    end
  endgenerate

  // Rotate a beat up by whole LLRs
  function [BEAT_W-1:0] rotate_up;
    input [BEAT_W-1:0] data;
    input [POS_W-1:0] amount;
    integer level;
    reg [BEAT_W-1:0] value;
    begin
      value = data;
      for (level = 0; level < POS_W; level = level + 1) begin
        if (amount[level])
          value = (value << (CH_W << level)) | (value >> (BEAT_W - (CH_W << level)));
      end
      rotate_up = value;
    end
  endfunction

  // Chunk of the held beat that goes into the column under assembly
  wire [ZC_W-1:0] zc = params_reg[`NRV_CBP_ZC];
  wire [COL_ADDR_W-1:0] col_total = params_reg[`NRV_CBP_BG2] ? COLS_BG2[COL_ADDR_W-1:0] :
      COLS_BG1[COL_ADDR_W-1:0];
  wire all_done = (col_count_reg == col_total);
  wire step = (state_reg == ST_LOAD) && beat_valid_reg;
  wire assemble = step && !all_done;

  wire [POS_W:0] avail = BEAT[POS_W:0] - {1'b0, beat_pos_reg};
  wire [ZC_W-1:0] room = zc - lane_pos_reg;
  wire col_end = (room <= {{(ZC_W - POS_W - 1) {1'b0}}, avail});
  wire [ZC_W-1:0] spill = {{(ZC_W - POS_W - 1) {1'b0}}, avail} - room;

  // Spill the rest of the beat into the next column when it cannot fill that column too
  wire spill_on = col_end && (spill != {ZC_W{1'b0}}) && (spill < zc);
  wire beat_done = !col_end || (spill == {ZC_W{1'b0}}) || spill_on;
  wire take_beat = step && (all_done || beat_done);
  wire [ZC_W-1:0] cur_end = col_end ? zc : lane_pos_reg + {{(ZC_W - POS_W - 1) {1'b0}}, avail};
  wire cur_start = (lane_pos_reg == {ZC_W{1'b0}});

  wire [POS_W-1:0] cur_amount = lane_pos_reg[POS_W-1:0] - beat_pos_reg;
  wire [POS_W-1:0] next_amount = cur_amount - zc[POS_W-1:0];

  // Builds with fewer than 64 lanes use only part of each rotated beat
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BEAT_W-1:0] cur_data = rotate_up(beat_data_reg, cur_amount);
  wire [BEAT_W-1:0] next_data = rotate_up(beat_data_reg, next_amount);
  /* verilator lint_on UNUSEDSIGNAL */

  // Chunk data for the lanes, one cycle after the decision
  reg [BEAT_W-1:0] fill_cur_data_reg;
  reg [BEAT_W-1:0] fill_next_data_reg;

  always @(posedge clk) begin
    if (assemble) begin
      fill_cur_data_reg  <= cur_data;
      fill_next_data_reg <= next_data;
    end
  end

  // Column registers alternate so that a beat can close one column and open the next. The
  // chunk decision is registered once per group of lanes and applied in the next cycle, so no
  // lane-wide net leaves the assembly logic.
  genvar group, buffer, lane;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam FIRST = group * GROUP_LANES;
      localparam LAST = ((group + 1) * GROUP_LANES < LANES) ? (group + 1) * GROUP_LANES : LANES;

      reg            fill_valid_reg;
      reg            fill_sel_reg;
      reg            fill_start_reg;
      reg            fill_spill_on_reg;
      reg [ZC_W-1:0] fill_low_reg;
      reg [ZC_W-1:0] fill_high_reg;
      reg [ZC_W-1:0] fill_spill_reg;

      // Register the chunk decision
      (* keep *)
      always @(posedge clk) begin
        if (!rst_n) begin
          fill_valid_reg <= 1'b0;
        end else begin
          fill_valid_reg <= assemble;
        end
      end

      // Register the chunk range
      (* keep *)
      always @(posedge clk) begin
        fill_sel_reg      <= col_sel_reg;
        fill_start_reg    <= cur_start;
        fill_spill_on_reg <= spill_on;
        fill_low_reg      <= lane_pos_reg;
        fill_high_reg     <= cur_end;
        fill_spill_reg    <= spill;
      end

      // Load each lane from the chunk it falls in
      for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_col
        wire is_cur = (fill_sel_reg == buffer);
        for (lane = FIRST; lane < LAST; lane = lane + 1) begin : g_lane
          localparam SLOT = lane % BEAT;
          wire in_cur = (lane >= fill_low_reg) && (lane < fill_high_reg);
          wire in_next = (lane < fill_spill_reg);
          wire load = fill_valid_reg && (is_cur ? (in_cur || fill_start_reg) : fill_spill_on_reg);
          wire [CH_W-1:0] value = is_cur ?
              (in_cur ? fill_cur_data_reg[SLOT*CH_W+:CH_W] : {CH_W{1'b0}}) :
              (in_next ? fill_next_data_reg[SLOT*CH_W+:CH_W] : {CH_W{1'b0}});

          always @(posedge clk) begin
            if (load) col_reg[buffer][lane*CH_W+:CH_W] <= value;
          end
        end
      end
    end
  endgenerate

  // Assembly position
  always @(posedge clk) begin
    if (!rst_n || state_reg == ST_IDLE) begin
      beat_pos_reg  <= {POS_W{1'b0}};
      lane_pos_reg  <= {ZC_W{1'b0}};
      col_count_reg <= {COL_ADDR_W{1'b0}};
      col_sel_reg   <= 1'b0;
    end else if (assemble) begin
      if (!col_end) begin
        beat_pos_reg <= {POS_W{1'b0}};
        lane_pos_reg <= cur_end;
      end else begin
        col_count_reg <= col_count_reg + 1'b1;
        col_sel_reg   <= !col_sel_reg;
        if (beat_done) begin
          beat_pos_reg <= {POS_W{1'b0}};
          lane_pos_reg <= spill;
        end else begin
          beat_pos_reg <= beat_pos_reg + room[POS_W-1:0];
          lane_pos_reg <= {ZC_W{1'b0}};
        end
      end
    end
  end

  // Column write, two cycles after the column closes and one after its last chunk lands
  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) begin
      col_write_pend_reg <= 1'b0;
      col_write_reg      <= 1'b0;
    end else begin
      col_write_pend_reg <= assemble && col_end;
      col_write_reg      <= col_write_pend_reg;
    end
  end

  (* keep *)
  always @(posedge clk) begin
    if (assemble && col_end) begin
      col_write_pend_sel_reg  <= col_sel_reg;
      col_write_pend_addr_reg <= col_count_reg;
    end
    if (col_write_pend_reg) begin
      col_write_sel_reg  <= col_write_pend_sel_reg;
      col_write_addr_reg <= col_write_pend_addr_reg;
    end
  end

  // Register a further copy of the write enable and address for every other group of macros. The
  // keep attribute on the blocks above stops synthesis from merging copy 0 into the others.
  wire [PORT_COPIES-1:0] col_write_en;
  wire [PORT_COPIES*COL_ADDR_W-1:0] col_write_addr;

  assign col_write_en[0] = col_write_reg;
  assign col_write_addr[COL_ADDR_W-1:0] = col_write_addr_reg;

  genvar copy;
  generate
    for (copy = 1; copy < PORT_COPIES; copy = copy + 1) begin : g_col_write
      reg                  en_reg;
      reg [COL_ADDR_W-1:0] addr_reg;

      (* keep *)
      always @(posedge clk) begin
        if (!rst_n) en_reg <= 1'b0;
        else en_reg <= col_write_pend_reg;
      end

      (* keep *)
      always @(posedge clk) begin
        if (col_write_pend_reg) addr_reg <= col_write_pend_addr_reg;
      end

      assign col_write_en[copy] = en_reg;
      assign col_write_addr[copy*COL_ADDR_W+:COL_ADDR_W] = addr_reg;
    end
  endgenerate

  // Beat register
  assign s_load_ready = ready_en_reg && (state_reg == ST_IDLE || state_reg == ST_LOAD) &&
      (!beat_valid_reg || (take_beat && !beat_last_reg));
  wire accept = s_load_valid && s_load_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
      beat_last_reg  <= 1'b0;
    end else if (accept) begin
      beat_valid_reg <= 1'b1;
      beat_last_reg  <= s_load_last;
    end else if (take_beat) begin
      beat_valid_reg <= 1'b0;
      beat_last_reg  <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (accept) beat_data_reg <= beat_quant;
  end

  always @(posedge clk) begin
    if (accept && state_reg == ST_IDLE) params_reg <= s_load_params;
  end

  // Buffer state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= ST_IDLE;
      ready_en_reg <= 1'b0;
    end else begin
      ready_en_reg <= 1'b1;
      case (state_reg)
        ST_IDLE:  if (accept) state_reg <= ST_LOAD;
        ST_LOAD:  if (take_beat && beat_last_reg) state_reg <= ST_DRAIN;
        ST_DRAIN: if (!col_write_pend_reg) state_reg <= ST_HELD;
        default:  if (ib_release) state_reg <= ST_IDLE;
      endcase
    end
  end

  assign load_free = (state_reg == ST_IDLE);
  assign ib_valid  = (state_reg == ST_HELD);
  assign ib_params = params_reg;

  // Input buffer
  nrv_ram_1r1w #(
      .WIDTH (COL_W),
      .DEPTH (COLS_BG1),
      .ADDR_W(COL_ADDR_W),
      .COPIES(PORT_COPIES)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (col_write_en),
      .wr_addr(col_write_addr),
      .wr_data(col_reg[col_write_sel_reg]),
      .rd_en  (ib_rd_en),
      .rd_addr(ib_rd_col),
      .rd_data(ib_rd_data)
  );

endmodule
