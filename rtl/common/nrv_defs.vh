// Narva-LDPC shared definitions

`ifndef NRV_DEFS_VH
`define NRV_DEFS_VH

// Build parameters
`ifndef NRV_LANES
`define NRV_LANES 384
`endif
`define NRV_ZC_W 9
`define NRV_ILS_W 3
`define NRV_SHIFT_W 9

// Soft-value widths
`define NRV_LLR_W 8
`define NRV_SUM_W 12
`define NRV_CH_W 6
`define NRV_POST_W 9
`define NRV_MAG_W 5

// Offset adjustment tables, one signed entry per base-graph row
`define NRV_ADJ_W 4
`define NRV_ADJ_WORDS 6
`define NRV_BG1_ROWS 46
`define NRV_BG2_ROWS 42
`define NRV_ADJ_BG1_W 184
`define NRV_ADJ_BG2_W 168

// HARQ buffer formats, and the magnitude levels of the compressed ones with
// level i in bits 7i+6:7i
`define NRV_HARQ_FMT_W 2
`define NRV_HARQ_FMT_8 2'd0
`define NRV_HARQ_FMT_5 2'd1
`define NRV_HARQ_FMT_4 2'd2
`define NRV_HARQ_BYTES_W 15
`define NRV_HARQ_BEATS_W 9
`define NRV_HARQ_LEVEL_W 7
`define NRV_HARQ_LEVELS_5 {7'd127, 7'd37, 7'd30, 7'd27, 7'd21, 7'd19, 7'd17, 7'd15, 7'd13, 7'd11, 7'd9, 7'd7, 7'd5, 7'd3, 7'd1, 7'd0}
`define NRV_HARQ_LEVELS_4 {7'd127, 7'd27, 7'd19, 7'd16, 7'd11, 7'd8, 7'd3, 7'd0}

// Memory bus
`define NRV_AXI_DATA_W 512
`define NRV_AXI_ADDR_W 64
`define NRV_AXI_ID_W 4
`define NRV_AXI_STRB_W 64
`define NRV_BEAT_BYTES 64
`define NRV_LEN_W 32

// Stream widths
`define NRV_LLR_PER_BEAT 64
`define NRV_HD_W 64

// Limits
`define NRV_MAX_C 64
`define NRV_C_W 7
`define NRV_MAX_REP 16
`define NRV_ITER_W 5
`define NRV_A_W 20
`define NRV_E_W 20
`define NRV_N_W 15
`define NRV_K_W 14
`define NRV_TAG_W 16
`define NRV_RINGS 8
`define NRV_RING_W 3

// Job opcodes
`define NRV_OP_DECODE 4'd1
`define NRV_OP_ENCODE 4'd2

// Completion status codes
`define NRV_ST_OK 8'd0
`define NRV_ST_PARAM_ERR 8'd1
`define NRV_ST_DMA_RD_ERR 8'd2
`define NRV_ST_DMA_WR_ERR 8'd3
`define NRV_ST_ABORTED 8'd4
`define NRV_ST_FLUSHED 8'd5
`define NRV_ST_LEN_ERR 8'd6
`define NRV_ST_SEQ_ERR 8'd7

// DMA error phases
`define NRV_PH_NONE 4'd0
`define NRV_PH_SOFT_RD 4'd2
`define NRV_PH_HARQ_RD 4'd3
`define NRV_PH_HARQ_WR 4'd4
`define NRV_PH_TB_RD 4'd5
`define NRV_PH_OUT_WR 4'd6

// Descriptor fields (64 bytes, little-endian, bit 32*w+b is bit b of word w)
`define NRV_DESC_W 512
`define NRV_D_TAG 15:0
`define NRV_D_OPCODE 19:16
`define NRV_D_BG2 20
`define NRV_D_NEW_DATA 21
`define NRV_D_HARQ_EN 22
`define NRV_D_ET_EN 23
`define NRV_D_POOL_EN 24
`define NRV_D_LBRM_EN 25
`define NRV_D_RV 27:26
`define NRV_D_HARQ_FMT 29:28
`define NRV_D_A 51:32
`define NRV_D_G 95:64
`define NRV_D_QM 99:96
`define NRV_D_NL 102:100
`define NRV_D_SHIFT 106:104
`define NRV_D_OFFSET 111:108
`define NRV_D_MAX_ITER 116:112
`define NRV_D_ITER_CAP 124:120
`define NRV_D_TBS_LBRM 159:128
`define NRV_D_SKIP_THR 164:160
`define NRV_D_IN_ADDR 255:192
`define NRV_D_OUT_ADDR 319:256
`define NRV_D_HARQ_ADDR 383:320
`define NRV_D_COOKIE 447:384

// Completion record fields (64 bytes)
`define NRV_CPL_W 512
`define NRV_R_TAG 15:0
`define NRV_R_OPCODE 19:16
`define NRV_R_RING 22:20
`define NRV_R_STATUS 31:24
`define NRV_R_TB_CRC_OK 32
`define NRV_R_RESP 35:34
`define NRV_R_PHASE 39:36
`define NRV_R_C 46:40
`define NRV_R_FAIL_COUNT 54:48
`define NRV_R_FAIL_MAP 127:64
`define NRV_R_ITER_SUM 143:128
`define NRV_R_ITER_MIN 151:144
`define NRV_R_ITER_MAX 159:152
`define NRV_R_DESC_INDEX 175:160
`define NRV_R_COOKIE 255:192

// Derived TB parameters (nrv_tb_params output)
`define NRV_TBP_W 249
`define NRV_TBP_BG2 0
`define NRV_TBP_ZC 9:1
`define NRV_TBP_ILS 12:10
`define NRV_TBP_KB 17:13
`define NRV_TBP_C 24:18
`define NRV_TBP_KPRIME 38:25
`define NRV_TBP_K 52:39
`define NRV_TBP_F 66:53
`define NRV_TBP_N 81:67
`define NRV_TBP_NCB 96:82
`define NRV_TBP_E_LO 116:97
`define NRV_TBP_E_HI 136:117
`define NRV_TBP_C_SPLIT 143:137
`define NRV_TBP_K0 158:144
`define NRV_TBP_CRC24A 159
`define NRV_TBP_LCB 160
`define NRV_TBP_A 180:161
`define NRV_TBP_G 212:181
`define NRV_TBP_QM 216:213
`define NRV_TBP_NL 219:217
`define NRV_TBP_RV 221:220
`define NRV_TBP_ERR 222
`define NRV_TBP_HARQ_FMT 224:223
`define NRV_TBP_HARQ_BYTES 239:225
`define NRV_TBP_HARQ_BEATS 248:240

// Code-block parameters into a decoder core
`define NRV_CBP_W 67
`define NRV_CBP_BG2 0
`define NRV_CBP_ZC 9:1
`define NRV_CBP_ILS 12:10
`define NRV_CBP_KPRIME 26:13
`define NRV_CBP_MAX_ITER 31:27
`define NRV_CBP_ITER_CAP 36:32
`define NRV_CBP_ET_EN 37
`define NRV_CBP_POOL_EN 38
`define NRV_CBP_SHIFT 41:39
`define NRV_CBP_OFFSET 45:42
`define NRV_CBP_TAG 61:46
`define NRV_CBP_RING 61:59
`define NRV_CBP_SKIP_THR 66:62

// Layer skipping: threshold width and the count of skipped layer processings per code block
`define NRV_SKIP_W 5
`define NRV_SKIP_CNT_W 11

// Code-block result from a decoder core
`define NRV_CBR_W 23
`define NRV_CBR_ITERS 4:0
`define NRV_CBR_CONVERGED 5
`define NRV_CBR_ABORTED 6
`define NRV_CBR_TAG 22:7

// Register map (byte offsets)
`define NRV_REG_ID 12'h000
`define NRV_REG_VERSION 12'h004
`define NRV_REG_CAPS 12'h008
`define NRV_REG_IRQ_STATUS 12'h010
`define NRV_REG_IRQ_ENABLE 12'h014
`define NRV_REG_DEC_STATUS 12'h018
`define NRV_REG_DEC_CTRL 12'h01C
`define NRV_REG_STAT_JOBS 12'h020
`define NRV_REG_STAT_CBS 12'h024
`define NRV_REG_STAT_CB_FAIL 12'h028
`define NRV_REG_STAT_ITERS 12'h02C
`define NRV_REG_STAT_ERRORS 12'h030
`define NRV_REG_STAT_SKIPPED 12'h034
`define NRV_REG_STAT_LEFT_OUT 12'h038
`define NRV_REG_RING_BASE 12'h100
`define NRV_REG_RING_STRIDE 12'h040
`define NRV_RING_DESC_LO 6'h00
`define NRV_RING_DESC_HI 6'h04
`define NRV_RING_SIZE 6'h08
`define NRV_RING_HEAD 6'h0C
`define NRV_RING_TAIL 6'h10
`define NRV_RING_CPL_LO 6'h14
`define NRV_RING_CPL_HI 6'h18
`define NRV_RING_CPL_HEAD 6'h1C
`define NRV_RING_CPL_TAIL 6'h20
`define NRV_RING_CTRL 6'h24
`define NRV_RING_STATUS 6'h28
`define NRV_RING_ERR_SLOT 6'h2C
`define NRV_RING_ERR_INFO 6'h30
`define NRV_REG_OFFSET_BG1 12'h300
`define NRV_REG_OFFSET_BG2 12'h320
`define NRV_REG_CMD_BASE 12'h400
`define NRV_REG_CMD_PUSH 12'h440
`define NRV_REG_CMD_STATUS 12'h444
`define NRV_REG_CMD_CTRL 12'h448

`define NRV_ID_VALUE 32'h4E52_564C
`define NRV_VERSION_VALUE 32'h0001_0300

`endif
