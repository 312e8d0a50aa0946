// Decoder write-back sequencer

`include "nrv_defs.vh"

module nrv_sched_write #(
    // Copies of the Q-buffer read, posterior write and minimum-memory controls per half, one per
    // group of macros
    parameter POST_COPIES = 1,
    parameter QBUF_COPIES = 1,
    parameter MIN_COPIES  = 1,
    parameter SIGN_COPIES = 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Layer records from the read issue
    input  wire                       layer_push,
    input  wire [                5:0] layer_base,
    input  wire [                8:0] layer_start,
    input  wire                       layer_tag,
    input  wire                       layer_bg2,
    input  wire                       layer_iter_last,
    input  wire                       layer_fin,
    input  wire [                1:0] layer_en,
    input  wire [                1:0] layer_skip,
    input  wire [                1:0] layer_slot,
    input  wire [  2*`NRV_ITER_W-1:0] layer_iter,
    input  wire                       layer_tent,
    input  wire [                5:0] layer_row,
    input  wire                       layer_final,
    // Code blocks that may write, per half and slot
    input  wire [                3:0] slot_run,
    // Edge side information, written at read issue
    input  wire                       side_wr_en,
    input  wire [                5:0] side_wr_slot,
    input  wire [                6:0] side_wr_col,
    input  wire [   `NRV_SHIFT_W-1:0] side_wr_vmod,
    input  wire [                8:0] side_wr_edge,
    input  wire                       side_wr_sys,
    // Minimum memory
    input  wire                       min_rd_now,
    input  wire [                5:0] min_rd_row,
    output wire                       min_written,
    output wire [                1:0] min_written_en,
    output wire [                1:0] min_written_slot,
    output wire [                5:0] min_written_row,
    // Schedule table, write order
    output wire                       rom_bg2,
    output wire [                8:0] rom_index,
    input  wire [                4:0] rom_pos,
    input  wire                       rom_last,
    // Scoreboard, forwarding and layers in flight
    output wire                       wm1_valid,
    output wire [                5:0] wm1_qslot,
    output wire                       w_valid,
    output wire                       w_tag,
    output wire [                6:0] w_col,
    output wire [                1:0] w_en,
    output wire [   `NRV_SHIFT_W-1:0] w_vmod,
    output wire [                1:0] w_slot,
    output wire [                1:0] wb_en,
    output wire [                1:0] wb_slot,
    output wire                       retire_valid,
    output wire [                1:0] retire_en,
    output wire [                1:0] retire_slot,
    // Layer write enables taken at the start of each write phase
    output wire                       wstart_valid,
    output wire [                5:0] wstart_row,
    output wire [                1:0] wstart_wen,
    // Convergence and block control
    input  wire [                1:0] wb_changed_any,
    output wire [                1:0] changed_valid,
    output wire [                1:0] changed_slot,
    output wire [                1:0] changed_iter,
    output wire                       dec_valid,
    output wire [                1:0] dec_en,
    output wire [                1:0] dec_slot,
    output wire [  2*`NRV_ITER_W-1:0] dec_iter,
    output wire                       write_idle,
    output wire                       state_hold,
    output wire                       write_empty,
    output wire [                3:0] hd_busy,
    // Hard-decision slots
    output wire [                1:0] hd_wr_en,
    output wire [                1:0] hd_wr_slot,
    output wire [                4:0] hd_wr_col,
    output wire [   `NRV_SHIFT_W-1:0] hd_wr_shift,
    // Datapath, the copies of half B above those of half A
    output wire [   2*MIN_COPIES-1:0] min_en,
    output wire [   2*MIN_COPIES-1:0] min_wr_en,
    output wire [ 2*MIN_COPIES*6-1:0] min_addr,
    output wire                       min_fin_next,
    output wire                       q_rd_en,
    output wire [                5:0] q_rd_slot,
    output wire [                4:0] wm1_pos,
    output wire                       wm1_fin,
    output wire                       wb_valid,
    output wire [                6:0] wb_col,
    output wire [                8:0] wb_edge,
    output wire [   `NRV_SHIFT_W-1:0] wb_vmod,
    output wire [  2*`NRV_ITER_W-1:0] wb_iter,
    output wire [  2*QBUF_COPIES-1:0] qbuf_rd_en,
    output wire [2*QBUF_COPIES*6-1:0] qbuf_rd_slot,
    output wire [  2*POST_COPIES-1:0] post_wr_en,
    output wire [2*POST_COPIES*7-1:0] post_wr_col,
    output wire [  2*SIGN_COPIES-1:0] sign_wr_en,
    output wire [2*SIGN_COPIES*9-1:0] sign_wr_edge
);

  localparam ITER_W = `NRV_ITER_W;
  localparam SH_W = `NRV_SHIFT_W;
  localparam QSLOTS = 64;
  localparam LAYER_FIFO_DEPTH = 4;

  // Layer records between read and write phases
  reg [5:0] lf_base_reg[0:LAYER_FIFO_DEPTH-1];
  reg [8:0] lf_start_reg[0:LAYER_FIFO_DEPTH-1];
  reg [2*ITER_W-1:0] lf_iter_reg[0:LAYER_FIFO_DEPTH-1];
  reg [1:0] lf_en_reg[0:LAYER_FIFO_DEPTH-1];
  reg [1:0] lf_skip_reg[0:LAYER_FIFO_DEPTH-1];
  reg [1:0] lf_slot_reg[0:LAYER_FIFO_DEPTH-1];
  reg [LAYER_FIFO_DEPTH-1:0] lf_tag_reg;
  reg [LAYER_FIFO_DEPTH-1:0] lf_bg2_reg;
  reg [LAYER_FIFO_DEPTH-1:0] lf_iter_last_reg;
  reg [LAYER_FIFO_DEPTH-1:0] lf_fin_reg;
  reg [LAYER_FIFO_DEPTH-1:0] lf_tent_reg;
  reg [5:0] lf_row_reg[0:LAYER_FIFO_DEPTH-1];
  reg [1:0] lf_head_reg;
  reg [1:0] lf_tail_reg;
  reg [2:0] lf_count_reg;
  reg [2:0] fin_ready_reg;

  // Edge side information by Q-buffer slot
  reg [6:0] side_col_reg[0:QSLOTS-1];
  reg [SH_W-1:0] side_vmod_reg[0:QSLOTS-1];
  reg [8:0] side_edge_reg[0:QSLOTS-1];
  reg [QSLOTS-1:0] side_sys_reg;

  // Write sequencer. A layer carries the halves that read it (ren) and, from its first write on,
  // the iteration mask (wen) and the halves that write it (write). A half that skips the layer
  // is in the mask but does not write.
  reg ws_active_reg;
  reg [8:0] ws_index_reg;
  reg [5:0] ws_base_reg;
  reg [2*ITER_W-1:0] ws_iter_reg;
  reg [1:0] ws_ren_reg;
  reg [1:0] ws_wen_reg;
  reg [1:0] ws_write_reg;
  reg [1:0] ws_slot_reg;
  reg ws_tag_reg;
  reg ws_bg2_reg;
  reg ws_iter_last_reg;
  reg ws_fin_reg;
  reg dec_wait_reg;
  reg state_hold_reg;

  // Write pipeline
  reg wm1_valid_reg;
  reg [5:0] wm1_qslot_reg;
  reg [4:0] wm1_pos_reg;
  reg wm1_fin_reg;
  reg wm1_tag_reg;
  reg wm1_dec_reg;
  reg wm1_end_reg;
  reg [1:0] wm1_ren_reg;
  reg [1:0] wm1_wen_reg;
  reg [1:0] wm1_write_reg;
  reg [1:0] wm1_slot_reg;
  reg [2*ITER_W-1:0] wm1_iter_reg;
  reg w_valid_reg;
  reg w_tag_reg;
  reg [6:0] w_col_reg;
  reg [8:0] w_edge_reg;
  reg [SH_W-1:0] w_vmod_reg;
  reg w_sys_reg;
  reg w_dec_reg;
  reg w_end_reg;
  reg [1:0] w_ren_reg;
  reg [1:0] w_wen_reg;
  reg [1:0] w_write_reg;
  reg [1:0] w_slot_reg;
  reg [2*ITER_W-1:0] w_iter_reg;
  reg wb_valid_reg;
  reg [6:0] wb_col_reg;
  reg [8:0] wb_edge_reg;
  reg [SH_W-1:0] wb_vmod_reg;
  reg wb_sys_reg;
  reg wb_dec_reg;
  reg wb_end_reg;
  reg [1:0] wb_ren_reg;
  reg [1:0] wb_wen_reg;
  reg [1:0] wb_write_reg;
  reg [1:0] wb_slot_reg;
  reg [2*ITER_W-1:0] wb_iter_reg;
  reg wc_valid_reg;
  reg wc_dec_reg;
  reg wc_end_reg;
  reg [1:0] wc_ren_reg;
  reg [1:0] wc_wen_reg;
  reg [1:0] wc_write_reg;
  reg [1:0] wc_slot_reg;
  reg [2*ITER_W-1:0] wc_iter_reg;
  reg [1:0] wc_changed_reg;
  reg hdb_valid_reg;
  reg [1:0] hdb_wen_reg;
  reg [1:0] hdb_slot_reg;
  reg [4:0] hdb_col_reg;
  reg [SH_W-1:0] hdb_vmod_reg;
  reg [2*ITER_W-1:0] hdb_iter_reg;
  reg hdc_valid_reg;
  reg [1:0] hdc_wen_reg;
  reg [1:0] hdc_slot_reg;
  reg [4:0] hdc_col_reg;
  reg [SH_W-1:0] hdc_vmod_reg;
  // Read only by the bound core checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2*ITER_W-1:0] hdc_iter_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg dec_valid_reg;
  reg [1:0] dec_en_reg;
  reg [1:0] dec_slot_reg;
  reg [2*ITER_W-1:0] dec_iter_reg;
  reg retire_valid_reg;
  reg [1:0] retire_en_reg;
  reg [1:0] retire_slot_reg;
  reg min_rd_reg;
  reg min_wr_req_reg;
  reg min_wr_pend_reg;
  reg [5:0] min_wr_row_reg;
  reg [1:0] min_wr_en_reg;
  reg [1:0] min_wr_slot_reg;
  reg min_wr_fin_reg;

  // Head of the layer records, or the layer being written
  wire [1:0] head = lf_head_reg;
  wire [8:0] ws_index_now = ws_active_reg ? ws_index_reg : lf_start_reg[head];
  wire [5:0] ws_base_now = ws_active_reg ? ws_base_reg : lf_base_reg[head];
  wire [2*ITER_W-1:0] ws_iter_now = ws_active_reg ? ws_iter_reg : lf_iter_reg[head];
  wire [1:0] ws_ren_now = ws_active_reg ? ws_ren_reg : lf_en_reg[head];
  wire [1:0] ws_slot_now = ws_active_reg ? ws_slot_reg : lf_slot_reg[head];
  wire ws_tag_now = ws_active_reg ? ws_tag_reg : lf_tag_reg[head];
  wire ws_bg2_now = ws_active_reg ? ws_bg2_reg : lf_bg2_reg[head];
  wire ws_iter_last_now = ws_active_reg ? ws_iter_last_reg : lf_iter_last_reg[head];
  wire ws_fin_now = ws_active_reg ? ws_fin_reg : lf_fin_reg[head];

  // Write mask of a layer, taken at its first write: a half writes only the layers of a code
  // block that may still write
  wire [1:0] head_wen = {
    lf_en_reg[head][1] && slot_run[{1'b1, lf_slot_reg[head][1]}],
    lf_en_reg[head][0] && slot_run[{1'b0, lf_slot_reg[head][0]}]
  };
  wire [1:0] ws_wen_now = ws_active_reg ? ws_wen_reg : head_wen;

  // Layer write enable: the mask without the halves that skip the layer
  wire [1:0] head_write = head_wen & ~lf_skip_reg[head];
  wire [1:0] ws_write_now = ws_active_reg ? ws_write_reg : head_write;

  // Hold the first write of a stream iteration that a half read before the decision of its
  // previous iteration was known, until that decision has been taken
  wire hold = lf_tent_reg[head] && dec_wait_reg;

  // A first layer that waits for its hold keeps its final state. Note when the record two places
  // from the tail is such a layer, because the layer being read then finalizes into its set.
  wire [1:0] two_back = lf_tail_reg - 2'd2;
  wire two_back_waits = (lf_count_reg >= 3'd2) && lf_tent_reg[two_back] &&
      !(ws_active_reg && (lf_head_reg == two_back));

  // Write sequencer start and progress
  wire lf_empty = (lf_count_reg == 3'd0);
  wire final_ready = (fin_ready_reg != 3'd0) || layer_final;
  wire ws_go = ws_active_reg || (!lf_empty && final_ready && !hold);
  wire ws_start = !ws_active_reg && ws_go;
  wire ws_layer_done = ws_go && rom_last;

  // Layer records
  wire lf_pop = ws_layer_done;
  always @(posedge clk) begin
    if (!rst_n) begin
      lf_head_reg   <= 2'd0;
      lf_tail_reg   <= 2'd0;
      lf_count_reg  <= 3'd0;
      fin_ready_reg <= 3'd0;
    end else begin
      if (layer_push) lf_tail_reg <= lf_tail_reg + 2'd1;
      if (lf_pop) lf_head_reg <= lf_head_reg + 2'd1;
      lf_count_reg  <= lf_count_reg + {2'd0, layer_push} - {2'd0, lf_pop};
      fin_ready_reg <= fin_ready_reg + {2'd0, layer_final} - {2'd0, ws_start};
    end
  end

  always @(posedge clk) begin
    if (layer_push) begin
      lf_base_reg[lf_tail_reg]      <= layer_base;
      lf_start_reg[lf_tail_reg]     <= layer_start;
      lf_iter_reg[lf_tail_reg]      <= layer_iter;
      lf_en_reg[lf_tail_reg]        <= layer_en;
      lf_skip_reg[lf_tail_reg]      <= layer_skip;
      lf_slot_reg[lf_tail_reg]      <= layer_slot;
      lf_tag_reg[lf_tail_reg]       <= layer_tag;
      lf_bg2_reg[lf_tail_reg]       <= layer_bg2;
      lf_iter_last_reg[lf_tail_reg] <= layer_iter_last;
      lf_fin_reg[lf_tail_reg]       <= layer_fin;
      lf_tent_reg[lf_tail_reg]      <= layer_tent;
      lf_row_reg[lf_tail_reg]       <= layer_row;
    end
  end

  // Edge side information
  always @(posedge clk) begin
    if (side_wr_en) begin
      side_col_reg[side_wr_slot]  <= side_wr_col;
      side_vmod_reg[side_wr_slot] <= side_wr_vmod;
      side_edge_reg[side_wr_slot] <= side_wr_edge;
      side_sys_reg[side_wr_slot]  <= side_wr_sys;
    end
  end

  // Write sequencer and the decision that the next stream iteration may wait for
  always @(posedge clk) begin
    if (!rst_n) begin
      ws_active_reg    <= 1'b0;
      dec_wait_reg     <= 1'b0;
      state_hold_reg   <= 1'b0;
      wm1_valid_reg    <= 1'b0;
      w_valid_reg      <= 1'b0;
      wb_valid_reg     <= 1'b0;
      wc_valid_reg     <= 1'b0;
      hdb_valid_reg    <= 1'b0;
      hdc_valid_reg    <= 1'b0;
      dec_valid_reg    <= 1'b0;
      retire_valid_reg <= 1'b0;
    end else begin
      if (ws_start) ws_active_reg <= 1'b1;
      if (ws_layer_done) ws_active_reg <= 1'b0;
      if (ws_layer_done && ws_iter_last_now) dec_wait_reg <= 1'b1;
      else if (dec_valid_reg) dec_wait_reg <= 1'b0;
      state_hold_reg   <= two_back_waits;
      wm1_valid_reg    <= ws_go;
      w_valid_reg      <= wm1_valid_reg;
      wb_valid_reg     <= w_valid_reg;
      wc_valid_reg     <= wb_valid_reg;
      hdb_valid_reg    <= wb_valid_reg && wb_sys_reg;
      hdc_valid_reg    <= hdb_valid_reg;
      dec_valid_reg    <= wc_valid_reg && wc_dec_reg;
      retire_valid_reg <= wc_valid_reg && wc_end_reg;
    end
  end

  always @(posedge clk) begin
    if (ws_go) begin
      ws_index_reg     <= ws_index_now + 9'd1;
      ws_base_reg      <= ws_base_now;
      ws_iter_reg      <= ws_iter_now;
      ws_ren_reg       <= ws_ren_now;
      ws_wen_reg       <= ws_wen_now;
      ws_write_reg     <= ws_write_now;
      ws_slot_reg      <= ws_slot_now;
      ws_tag_reg       <= ws_tag_now;
      ws_bg2_reg       <= ws_bg2_now;
      ws_iter_last_reg <= ws_iter_last_now;
      ws_fin_reg       <= ws_fin_now;
    end
    wm1_qslot_reg   <= ws_base_now + {1'b0, rom_pos};
    wm1_pos_reg     <= rom_pos;
    wm1_fin_reg     <= ws_fin_now;
    wm1_tag_reg     <= ws_tag_now;
    wm1_dec_reg     <= ws_iter_last_now && rom_last;
    wm1_end_reg     <= rom_last;
    wm1_ren_reg     <= ws_ren_now;
    wm1_wen_reg     <= ws_wen_now;
    wm1_write_reg   <= ws_write_now;
    wm1_slot_reg    <= ws_slot_now;
    wm1_iter_reg    <= ws_iter_now;
    w_tag_reg       <= wm1_tag_reg;
    w_col_reg       <= side_col_reg[wm1_qslot_reg];
    w_edge_reg      <= side_edge_reg[wm1_qslot_reg];
    w_vmod_reg      <= side_vmod_reg[wm1_qslot_reg];
    w_sys_reg       <= side_sys_reg[wm1_qslot_reg];
    w_dec_reg       <= wm1_dec_reg;
    w_end_reg       <= wm1_end_reg;
    w_ren_reg       <= wm1_ren_reg;
    w_wen_reg       <= wm1_wen_reg;
    w_write_reg     <= wm1_write_reg;
    w_slot_reg      <= wm1_slot_reg;
    w_iter_reg      <= wm1_iter_reg;
    wb_col_reg      <= w_col_reg;
    wb_edge_reg     <= w_edge_reg;
    wb_vmod_reg     <= w_vmod_reg;
    wb_sys_reg      <= w_sys_reg;
    wb_dec_reg      <= w_dec_reg;
    wb_end_reg      <= w_end_reg;
    wb_ren_reg      <= w_ren_reg;
    wb_wen_reg      <= w_wen_reg;
    wb_write_reg    <= w_write_reg;
    wb_slot_reg     <= w_slot_reg;
    wb_iter_reg     <= w_iter_reg;
    wc_dec_reg      <= wb_dec_reg;
    wc_end_reg      <= wb_end_reg;
    wc_ren_reg      <= wb_ren_reg;
    wc_wen_reg      <= wb_wen_reg;
    wc_write_reg    <= wb_write_reg;
    wc_slot_reg     <= wb_slot_reg;
    wc_iter_reg     <= wb_iter_reg;
    wc_changed_reg  <= wb_changed_any;
    hdb_wen_reg     <= wb_write_reg;
    hdb_slot_reg    <= wb_slot_reg;
    hdb_col_reg     <= wb_col_reg[4:0];
    hdb_vmod_reg    <= wb_vmod_reg;
    hdb_iter_reg    <= wb_iter_reg;
    hdc_wen_reg     <= hdb_wen_reg;
    hdc_slot_reg    <= hdb_slot_reg;
    hdc_col_reg     <= hdb_col_reg;
    hdc_vmod_reg    <= hdb_vmod_reg;
    hdc_iter_reg    <= hdb_iter_reg;
    dec_en_reg      <= wc_wen_reg;
    dec_slot_reg    <= wc_slot_reg;
    dec_iter_reg    <= wc_iter_reg;
    retire_en_reg   <= wc_ren_reg;
    retire_slot_reg <= wc_slot_reg;
  end

  // Register one Q-buffer read, posterior write and sign write port copy per group of macros in
  // each half, from the same next state as wm1 and wb. A masked half reads its Q buffer but
  // writes nothing.
  genvar copy;
  generate
    for (copy = 0; copy < 2 * QBUF_COPIES; copy = copy + 1) begin : g_qbuf_rd
      reg       en_reg;
      reg [5:0] slot_reg;

      (* keep *)
      always @(posedge clk) begin
        if (!rst_n) en_reg <= 1'b0;
        else en_reg <= ws_go;
      end

      (* keep *)
      always @(posedge clk) begin
        slot_reg <= ws_base_now + {1'b0, rom_pos};
      end

      assign qbuf_rd_en[copy] = en_reg;
      assign qbuf_rd_slot[copy*6+:6] = slot_reg;
    end

    for (copy = 0; copy < 2 * POST_COPIES; copy = copy + 1) begin : g_post_wr
      localparam HALF = copy / POST_COPIES;

      reg       en_reg;
      reg [6:0] col_reg;

      (* keep *)
      always @(posedge clk) begin
        if (!rst_n) en_reg <= 1'b0;
        else en_reg <= w_valid_reg && w_write_reg[HALF];
      end

      (* keep *)
      always @(posedge clk) begin
        col_reg <= w_col_reg;
      end

      assign post_wr_en[copy] = en_reg;
      assign post_wr_col[copy*7+:7] = col_reg;
    end

    for (copy = 0; copy < 2 * SIGN_COPIES; copy = copy + 1) begin : g_sign_wr
      localparam HALF = copy / SIGN_COPIES;

      reg       en_reg;
      reg [8:0] edge_reg;

      (* keep *)
      always @(posedge clk) begin
        if (!rst_n) en_reg <= 1'b0;
        else en_reg <= w_valid_reg && w_write_reg[HALF];
      end

      (* keep *)
      always @(posedge clk) begin
        edge_reg <= w_edge_reg;
      end

      assign sign_wr_en[copy] = en_reg;
      assign sign_wr_edge[copy*9+:9] = edge_reg;
    end
  endgenerate

  // Give the minimum memory port to the layer read and write a layer's final state, under the
  // layer's write mask, in the first free cycle from two cycles after its first write. A layer can
  // start writing while its final state is still being formed, and the second cycle is the first
  // that sees it. Layer reads and layer starts are each at least three cycles apart, so a write
  // waits one cycle at most and leaves before the layer two later replaces the state. The read
  // of a layer is performed in the cycle after its first edge issues, so the port controls leave
  // registers and the issue decision never reaches the macro pins.
  wire min_start = ws_start && (head_write != 2'b00);
  wire min_wr_pend_next = min_wr_req_reg || (min_wr_pend_reg && min_rd_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      min_rd_reg      <= 1'b0;
      min_wr_req_reg  <= 1'b0;
      min_wr_pend_reg <= 1'b0;
    end else begin
      min_rd_reg      <= min_rd_now;
      min_wr_req_reg  <= min_start;
      min_wr_pend_reg <= min_wr_pend_next;
    end
  end

  // Register one copy of the port controls per group of macros in each half
  generate
    for (copy = 0; copy < 2 * MIN_COPIES; copy = copy + 1) begin : g_min
      localparam HALF = copy / MIN_COPIES;

      reg       en_reg;
      reg       wr_en_reg;
      reg [5:0] addr_reg;

      (* keep *)
      always @(posedge clk) begin
        if (!rst_n) begin
          en_reg    <= 1'b0;
          wr_en_reg <= 1'b0;
        end else begin
          en_reg    <= min_rd_now || (min_wr_pend_next && min_wr_en_reg[HALF]);
          wr_en_reg <= !min_rd_now && min_wr_pend_next && min_wr_en_reg[HALF];
        end
      end

      (* keep *)
      always @(posedge clk) begin
        addr_reg <= min_rd_now ? min_rd_row : min_wr_row_reg;
      end

      assign min_en[copy] = en_reg;
      assign min_wr_en[copy] = wr_en_reg;
      assign min_addr[copy*6+:6] = addr_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (min_start) begin
      min_wr_row_reg  <= lf_row_reg[head];
      min_wr_en_reg   <= head_write;
      min_wr_slot_reg <= lf_slot_reg[head];
      min_wr_fin_reg  <= lf_fin_reg[head];
    end
  end

  // Commit waits until the slot's last hard decisions have left, and a write that has left the
  // sequencer counts from then on, because an aborted code block finishes between two layers
  genvar slot;
  generate
    for (slot = 0; slot < 4; slot = slot + 1) begin : g_busy
      localparam HALF = slot / 2;
      localparam SLOT = slot % 2;

      assign hd_busy[slot] =
          (wm1_valid_reg && wm1_write_reg[HALF] && (wm1_slot_reg[HALF] == SLOT[0])) ||
          (w_valid_reg && w_write_reg[HALF] && (w_slot_reg[HALF] == SLOT[0])) ||
          (wb_valid_reg && wb_sys_reg && wb_write_reg[HALF] && (wb_slot_reg[HALF] == SLOT[0])) ||
          (hdb_valid_reg && hdb_wen_reg[HALF] && (hdb_slot_reg[HALF] == SLOT[0])) ||
          (hdc_valid_reg && hdc_wen_reg[HALF] && (hdc_slot_reg[HALF] == SLOT[0]));
    end
  endgenerate

  assign write_idle = !ws_active_reg;
  assign state_hold = state_hold_reg;
  assign write_empty = lf_empty && !ws_active_reg && !wm1_valid_reg && !w_valid_reg &&
      !wb_valid_reg && !wc_valid_reg && !hdb_valid_reg && !hdc_valid_reg && !dec_valid_reg &&
      !min_wr_req_reg && !min_wr_pend_reg;

  assign min_written = min_wr_pend_reg && !min_rd_reg;
  assign min_written_en = min_wr_en_reg;
  assign min_written_slot = min_wr_slot_reg;
  assign min_written_row = min_wr_row_reg;

  assign rom_bg2 = ws_bg2_now;
  assign rom_index = ws_index_now;

  assign wm1_valid = wm1_valid_reg;
  assign wm1_qslot = wm1_qslot_reg;
  assign w_valid = w_valid_reg;
  assign w_tag = w_tag_reg;
  assign w_col = w_col_reg;
  assign w_en = w_write_reg;
  assign w_vmod = w_vmod_reg;
  assign w_slot = w_slot_reg;
  assign wb_en = wb_write_reg;
  assign wb_slot = wb_slot_reg;
  assign retire_valid = retire_valid_reg;
  assign retire_en = retire_en_reg;
  assign retire_slot = retire_slot_reg;
  assign wstart_valid = ws_start;
  assign wstart_row = lf_row_reg[head];
  assign wstart_wen = head_write;

  assign changed_valid = {2{wc_valid_reg}} & wc_write_reg & wc_changed_reg;
  assign changed_slot = wc_slot_reg;
  assign changed_iter = {wc_iter_reg[ITER_W], wc_iter_reg[0]};
  assign dec_valid = dec_valid_reg;
  assign dec_en = dec_en_reg;
  assign dec_slot = dec_slot_reg;
  assign dec_iter = dec_iter_reg;

  assign hd_wr_en = {2{hdc_valid_reg}} & hdc_wen_reg;
  assign hd_wr_slot = hdc_slot_reg;
  assign hd_wr_col = hdc_col_reg;
  assign hd_wr_shift = hdc_vmod_reg;

  assign q_rd_en = wm1_valid_reg;
  assign q_rd_slot = wm1_qslot_reg;

  // Lane-wide controls, one stage ahead of the lanes
  assign min_fin_next = min_wr_fin_reg;
  assign wm1_pos = wm1_pos_reg;
  assign wm1_fin = wm1_fin_reg;
  assign wb_valid = wb_valid_reg;
  assign wb_col = wb_col_reg;
  assign wb_edge = wb_edge_reg;
  assign wb_vmod = wb_vmod_reg;
  assign wb_iter = wb_iter_reg;

endmodule
