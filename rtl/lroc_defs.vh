// =============================================================================
// lroc_defs.vh : shared widths, fields, codes and control word
// =============================================================================
`ifndef LROC_DEFS_VH
`define LROC_DEFS_VH

// -----------------------------------------------------------------------------
// Matrix geometry
// -----------------------------------------------------------------------------
`define LROC_NCOL_CHIP        32
`define LROC_CCOL_W           5
`define LROC_RROWS            96
`define LROC_RROW_W           7
`define LROC_RCOLS            4
`define LROC_RCOL_W           2
`define LROC_REGIONS          384
`define LROC_REGION_W         9
`define LROC_PIX_PER_REGION   4
`define LROC_PIX_W            2
`define LROC_PIX_PER_COL      1536
`define LROC_PIXCOLS_PER_CCOL 8
`define LROC_PIXROWS          192
`define LROC_REGION_ADDR_W    (`LROC_CCOL_W + `LROC_RROW_W + `LROC_RCOL_W)

// -----------------------------------------------------------------------------
// Region buffer
// -----------------------------------------------------------------------------
`define LROC_ENTRIES          6
`define LROC_ENTRY_W          3
`define LROC_STAMP_W          9

// sizes under ifndef are reduced by the formal proofs
`ifndef LROC_TAG_W
`define LROC_TAG_W            6
`endif
`ifndef LROC_TAGS
`define LROC_TAGS             64
`endif
`define LROC_OFFSET_W         2
`define LROC_MAP_W            4
`define LROC_TOT_W            4
`define LROC_TOT_OVF          4'd15
`define LROC_TRIM_W           5
`define LROC_TRIM_RESET       5'd16
`define LROC_LOSS_W           3
`define LROC_COL_LOSS_W       12
`define LROC_HITCNT_W         12
`define LROC_RECORD_W         22

// entry states
`define LROC_ENTRY_FREE       2'd0
`define LROC_ENTRY_HIT        2'd1
`define LROC_ENTRY_TAGGED     2'd2

// pixel configuration word
`define LROC_PIXCFG_W         7
`define LROC_PIXCFG_MASK      0
`define LROC_PIXCFG_INJ       1
`define LROC_PIXCFG_TRIM      6:2

// -----------------------------------------------------------------------------
// Timing to the crossing
// -----------------------------------------------------------------------------
// A hit of crossing h is allocated by its region in crossing h + HIT_DELAY.
// The tag-bus word of trigger crossing t is evaluated by the regions in
// crossing t + TRIG_DELAY.  Effective latency = programmed latency + LAT_OFFSET.
`define LROC_HIT_DELAY        2
`define LROC_TRIG_DELAY       6
`define LROC_LAT_OFFSET       4
`define LROC_LATENCY_MAX      500
`define LROC_CMD_DELAY        5

// clk_per phases inside a crossing (phase 0 starts at the clk_bx edge)
`define LROC_PHASES           10
`define LROC_PHASE_W          4
`define LROC_PHASE_CMD        4'd2
`define LROC_PHASE_CW         4'd7
`define LROC_PHASE_COL_COUNT  4'd1
`define LROC_PHASE_COL_READ   4'd2
`define LROC_PHASE_LAST       4'd9

// -----------------------------------------------------------------------------
// Matrix control word (periphery to column base, one per crossing)
// -----------------------------------------------------------------------------
`define LROC_CW_W             55
`define LROC_CW_TB_VALID      0
`define LROC_CW_TB_TAG        6:1
`define LROC_CW_TB_OFFSET     8:7
`define LROC_CW_OP            11:9
`define LROC_CW_OP_TAG        17:12
`define LROC_CW_RELOAD        18
`define LROC_CW_RELOAD_STAMP  27:19
`define LROC_CW_RELOAD_FLUSH  28
`define LROC_CW_CFG_OP        31:29
`define LROC_CW_CFG_CCOL      36:32
`define LROC_CW_CFG_RROW      43:37
`define LROC_CW_CFG_RCOL      45:44
`define LROC_CW_CFG_PIX       47:46
`define LROC_CW_CFG_DATA      54:48

// control word parts (trigger, reload, configuration)
`define LROC_CW_TRIG_W        (`LROC_CW_RELOAD)
`define LROC_CW_RELOAD_W      (`LROC_CW_RELOAD_FLUSH + 1 - `LROC_CW_RELOAD)
`define LROC_CW_CFG_W         (`LROC_CW_W - `LROC_CW_RELOAD_FLUSH - 1)

// tag operations
`define LROC_OP_W             3
`define LROC_OP_NONE          3'd0
`define LROC_OP_DRAIN         3'd1
`define LROC_OP_DROP_ONE      3'd2
`define LROC_OP_DROP_ALL_BUT  3'd3
`define LROC_OP_DROP_ALL      3'd4

// configuration accesses
`define LROC_CFG_OP_W         3
`define LROC_CFG_NONE         3'd0
`define LROC_CFG_WR_PIXEL     3'd1
`define LROC_CFG_WR_CCOL      3'd2
`define LROC_CFG_WR_MATRIX    3'd3
`define LROC_CFG_RD_PIXEL     3'd4
`define LROC_CFG_RD_STAMP     3'd5

// column read-back word
`define LROC_RDATA_W          9

// -----------------------------------------------------------------------------
// End-of-column words
// -----------------------------------------------------------------------------
`define LROC_HIT_WORD_W       32
`define LROC_HW_RROW          31:25
`define LROC_HW_RCOL          24:23
`define LROC_HW_MAP           22:19
`define LROC_HW_TOT3          18:15
`define LROC_HW_TOT2          14:11
`define LROC_HW_TOT1          10:7
`define LROC_HW_TOT0          6:3
`define LROC_HW_OFFSET        2:1

`define LROC_MARKER_W         32
`define LROC_MK_TAG           31:26
`define LROC_MK_HITS          25:14
`define LROC_MK_DROPPED       13:2

`ifndef LROC_EOC_HIT_DEPTH
`define LROC_EOC_HIT_DEPTH    128
`endif
`ifndef LROC_EOC_HIT_AW
`define LROC_EOC_HIT_AW       7
`endif
`ifndef LROC_EOC_MK_DEPTH
`define LROC_EOC_MK_DEPTH     64
`endif
`ifndef LROC_EOC_MK_AW
`define LROC_EOC_MK_AW        6
`endif

// -----------------------------------------------------------------------------
// Command frames
// -----------------------------------------------------------------------------
`define LROC_CMD_FRAME_W      16
`define LROC_CMD_W            4
`define LROC_FR_CODE          15:12
`define LROC_FR_PAYLOAD       11:2
`define LROC_FR_PARITY        1:0
`define LROC_FR_PATTERN       11:8
`define LROC_FR_TAG           7:2
`define LROC_FR_ADDR          11:4
`define LROC_FR_DATA          11:4
`define LROC_FR_INDEX         3:2
`define LROC_FR_CHIP_ID       11:8
`define LROC_INDEX_HIGH       2'd0
`define LROC_INDEX_LOW        2'd1
`define LROC_INDEX_ADDR       2'd2
`define LROC_SYNC_FRAME       16'hF69A
`define LROC_LOCK_SYNCS       4
`define LROC_UNLOCK_BAD       8

`define LROC_CODE_TRIGGER     4'h1
`define LROC_CODE_READ_REQ    4'h2
`define LROC_CODE_CLEAR       4'h3
`define LROC_CODE_BCR         4'h4
`define LROC_CODE_ECR         4'h5
`define LROC_CODE_REG_WRITE   4'h6
`define LROC_CODE_REG_READ    4'h7
`define LROC_CODE_INJECT      4'h9
`define LROC_CODE_DATA        4'hA
`define LROC_CODE_SYNC        4'hF

// -----------------------------------------------------------------------------
// Trigger table
// -----------------------------------------------------------------------------
`define LROC_SLOT_W           3
`define LROC_SLOT_FREE        3'd0
`define LROC_SLOT_PENDING     3'd1
`define LROC_SLOT_TAGGED      3'd2
`define LROC_SLOT_REQUESTED   3'd3
`define LROC_SLOT_READING     3'd4
`define LROC_SLOT_DROPPING    3'd5
`ifndef LROC_BUSY_SLOTS
`define LROC_BUSY_SLOTS       63
`endif
`define LROC_EVCNT_W          32
`define LROC_BCNT_W           12

// header flags
`define LROC_HFLAG_W          6
`define LROC_HFLAG_TAG_ERR    5
`define LROC_HFLAG_BC_ERR     4
`define LROC_HFLAG_LOST       3
`define LROC_HFLAG_DESYNC     2
`define LROC_HFLAG_GAP        1
`define LROC_HFLAG_INJ        0

// trailer flags
`define LROC_TFLAG_W          3
`define LROC_TFLAG_TRUNC      2
`define LROC_TFLAG_MRESET     1
`define LROC_TFLAG_MERR       0

// event descriptor, trigger table to event builder
`define LROC_EVD_W            58
`define LROC_EVD_EVCNT        57:26
`define LROC_EVD_BCNT         25:14
`define LROC_EVD_TAG          13:8
`define LROC_EVD_WINDOW       7:6
`define LROC_EVD_HFLAGS       5:0

// -----------------------------------------------------------------------------
// Event records (bit stream, most significant bit first)
// -----------------------------------------------------------------------------
`define LROC_REC_HEADER       2'b11
`define LROC_REC_HIT_ABS      2'b10
`define LROC_REC_HIT_DELTA    2'b01
`define LROC_REC_ESCAPE       2'b00
`define LROC_ESC_PAD          2'b00
`define LROC_ESC_TRAILER      2'b01
`define LROC_HEADER_BITS      45
// header fields, bit 0 is the header's last bit
`define LROC_HDR_TYPE         44:43
`define LROC_HDR_EVCNT        42:27
`define LROC_HDR_BCNT         26:15
`define LROC_HDR_TAG          14:9
`define LROC_HDR_WINDOW       8:7
`define LROC_HDR_FLAGS        6:1
`define LROC_HDR_FORMAT       0
`define LROC_TRAILER_BITS     35
`define LROC_TRUNC_CNT_W      16
`define LROC_HEADER_EVCNT_W   16
`define LROC_DELTA_W          4
`define LROC_DELTA_MAX        15
`define LROC_HITCAP_W         10
`define LROC_EVHITS_W         10
`define LROC_REC_MIN_ROOM     4
// tree records
`define LROC_TREE_LEAVES      16
`define LROC_TREE_LEAF_W      4
`define LROC_TREE_CODE_MAX    30
`define LROC_TREE_REC_MIN     14
`define LROC_TREE_REC_MAX     110
// -----------------------------------------------------------------------------
// Builder items (column walk to tree unit)
// -----------------------------------------------------------------------------
`define LROC_ITEM_KIND_W      2
`define LROC_ITEM_LEN_W       6
`define LROC_ITEM_REC_W       51
`define LROC_ITEM_W           59
`define LROC_ITEM_KIND        58:57
`define LROC_ITEM_LEN         56:51
`define LROC_ITEM_REC         50:0
`define LROC_ITEM_HIT         2'd0
`define LROC_ITEM_HEADER      2'd1
`define LROC_ITEM_TRAILER     2'd2
`define LROC_ITEM_ROWEND      2'd3
// hit item: effective window above one, core column, hit word
`define LROC_IHIT_WIDE        37
`define LROC_IHIT_CCOL        36:32
`define LROC_IHIT_WORD        31:0
// row-end item causes
`define LROC_ROWEND_COLUMN    0
`define LROC_ROWEND_CAP       1
// -----------------------------------------------------------------------------
// Packer items (tree unit to packer)
// -----------------------------------------------------------------------------
`define LROC_PITEM_LEN_W      7
`define LROC_PITEM_REC_W      64
`define LROC_PITEM_W          74
`define LROC_PITEM_KIND       73:72
`define LROC_PITEM_MORE       71
`define LROC_PITEM_LEN        70:64
`define LROC_PITEM_REC        63:0
`define LROC_PITEM_RECORD     2'd3

// -----------------------------------------------------------------------------
// Lanes and blocks
// -----------------------------------------------------------------------------
`define LROC_LANES            4
`define LROC_LANE_W           32
`define LROC_BLOCK_W          64
`define LROC_SYNC_DATA        2'b01
`define LROC_SYNC_CTRL        2'b10
`define LROC_BT_IDLE          8'h1E
`define LROC_BT_REGISTER      8'h33
`define LROC_BT_MONITOR       8'h4B
`define LROC_BT_LUMI_HEADER   8'h55
`define LROC_BT_LUMI_DATA     8'h66
`define LROC_SCR_W            58
`define LROC_SCR_TAP_A        38
`define LROC_SCR_TAP_B        57
`define LROC_SCR_SEED         58'h3FF_FFFF_FFFF_FFFF
`define LROC_SVC_WINDOW       8
`define LROC_SYNC_W           2
`define LROC_FRAME_W          66

// chip ID in the service blocks
`define LROC_RB_ID            31:28
`define LROC_MB_ID            3:0
`define LROC_LH_ID            7:4
`define LROC_LD_ID            55:52

// tagged data block payload
`define LROC_TB_ID            63:60
`define LROC_TB_START         59
`define LROC_TB_AREA_W        59

// -----------------------------------------------------------------------------
// Merging input
// -----------------------------------------------------------------------------
`define LROC_BT_BREAK         8'h78
`define LROC_BRK_ID           55:52
`define LROC_BRK_CAUSE        45:40
`define LROC_BRK_DROPPED      15:0
`define LROC_BRK_CAUSE_W      6
`define LROC_BRK_DROPPED_W    16

// break causes
`define LROC_CAUSE_FULL       0
`define LROC_CAUSE_HEADER     1
`define LROC_CAUSE_TYPE       2
`define LROC_CAUSE_OWN_ID     3
`define LROC_CAUSE_UNLOCK     4
`define LROC_CAUSE_ENABLE     5

// block lock in the manner of 64b/66b, and forwarding qualification
`define LROC_LOCK_VALID       64
`define LROC_UNLOCK_WINDOW    64
`define LROC_UNLOCK_INVALID   16
`define LROC_QUALIFY_BLOCKS   64

// forwarding queue, blocks with their sync headers
`ifndef LROC_MERGE_DEPTH
`define LROC_MERGE_DEPTH      40
`endif
`define LROC_MERGE_AW         6

// -----------------------------------------------------------------------------
// Luminosity counts
// -----------------------------------------------------------------------------
// region hit counts per crossing: core column 0 to 384, matrix 0 to 12,288
`define LROC_COL_HITS_W       9
`define LROC_MATRIX_HITS_W    14

// histogram banks: two saturating bins of bunches 2w and 2w+1 per word
`ifndef LROC_LUMI_AW
`define LROC_LUMI_AW          11
`endif
`define LROC_LUMI_WORDS       (1 << `LROC_LUMI_AW)
`define LROC_LUMI_BIN_W       19
`define LROC_LUMI_WORD_W      39
`define LROC_LUMI_BIN_EVEN    37:19
`define LROC_LUMI_BIN_ODD     18:0

// luminosity header block payload
`define LROC_LH_NIBBLE        55:40
`define LROC_LH_ORBITS        39:20
`define LROC_LH_BINS          19:8
`define LROC_LH_FLAGS         3:0
`define LROC_LH_NIBBLE_W      16
`define LROC_LH_ORBITS_W      20
`define LROC_LH_BINS_W        12
`define LROC_LFLAG_W          4
`define LROC_LFLAG_EXTENDED   0
`define LROC_LFLAG_ORBIT      1
`define LROC_LFLAG_MRESET     2
`define LROC_LFLAG_SATURATED  3

// luminosity data block payload
`define LROC_LD_WORD          50:40
`define LROC_LD_BIN_EVEN      37:19
`define LROC_LD_BIN_ODD       18:0

// -----------------------------------------------------------------------------
// Register map
// -----------------------------------------------------------------------------
`define LROC_RADDR_W          8
`define LROC_RDATA16_W        16
`define LROC_CHIP_ID          16'h1E01

// chip addressing, ID 15 addresses every chip of a command line
`define LROC_CHIP_ID_W        4
`define LROC_CHIP_ID_ALL      4'hF

// configuration fields
`define LROC_WINDOW_W         `LROC_OFFSET_W
`define LROC_TIMEOUT_W        16
`define LROC_PACK_HOLD_W      8
`define LROC_LANE_CNT_W       2
`define LROC_INJ_COARSE_W     9
`define LROC_INJ_FINE_W       4
`define LROC_INJ_WIDTH_W      8
`define LROC_MON_INTERVAL_W   16
`define LROC_DSY_INTERVAL_W   16

`define LROC_REG_ID           8'h00
`define LROC_REG_LATENCY      8'h01
`define LROC_REG_WINDOW       8'h02
`define LROC_REG_MODE         8'h03
`define LROC_REG_TIMEOUT      8'h04
`define LROC_REG_HIT_CAP      8'h05
`define LROC_REG_PACK_HOLD    8'h06
`define LROC_REG_LANES        8'h07
`define LROC_REG_COLMASK_LO   8'h08
`define LROC_REG_COLMASK_HI   8'h09
`define LROC_REG_ORBIT        8'h0A
`define LROC_REG_INJ_CTRL     8'h0B
`define LROC_REG_INJ_DELAY    8'h0C
`define LROC_REG_INJ_WIDTH    8'h0D
`define LROC_REG_MON_INTERVAL 8'h0E
`define LROC_REG_DSY_INTERVAL 8'h0F
`define LROC_REG_PIX_ADDR     8'h10
`define LROC_REG_PIX_DATA     8'h11
`define LROC_REG_PIX_CMD      8'h12
`define LROC_REG_PIX_RDATA    8'h13
`define LROC_REG_LUMI_CTRL    8'h14
`define LROC_REG_MERGE        8'h15
`define LROC_REG_CFG_LAST     8'h1F

`define LROC_REG_CNT_FRAMES   8'h20
`define LROC_REG_CNT_LOST     8'h21
`define LROC_REG_CNT_TAGERR   8'h22
`define LROC_REG_CNT_BCERR    8'h23
`define LROC_REG_CNT_DESYNC   8'h24
`define LROC_REG_CNT_BUSY     8'h25
`define LROC_REG_CNT_CORRECT  8'h26
`define LROC_REG_CNT_REQERR   8'h27
`define LROC_REG_CNT_TIMEOUT  8'h28
`define LROC_REG_CNT_STALL    8'h29
`define LROC_REG_CNT_MARKERR  8'h2A
`define LROC_REG_CNT_TRUNC    8'h2B
`define LROC_REG_CNT_LUMI_EXT 8'h2C
`define LROC_REG_STATUS       8'h30
`define LROC_REG_EVCNT_LO     8'h31
`define LROC_REG_EVCNT_HI     8'h32
`define LROC_REG_BCNT         8'h33
`define LROC_REG_NEXT_TAG     8'h34
`define LROC_REG_LUMI_STATUS  8'h35
`define LROC_REG_LUMI_NIBBLE  8'h36
`define LROC_REG_CHIP_ID      8'h37
`define LROC_REG_CNT_MRG_HDR  8'h38
`define LROC_REG_CNT_MRG_TYPE 8'h39
`define LROC_REG_CNT_MRG_OWN  8'h3A
`define LROC_REG_CNT_MRG_LOCK 8'h3B
`define LROC_REG_CNT_MRG_FULL 8'h3C
`define LROC_REG_CNT_CLEAR    8'h3F
`define LROC_REG_CNT_LOSS0    8'h40

// reset values
`define LROC_LATENCY_RESET    9'd400
`define LROC_TIMEOUT_RESET    16'd4000
`define LROC_HIT_CAP_RESET    10'd1023
`define LROC_PACK_HOLD_RESET  8'd20
`define LROC_ORBIT_RESET      12'd3564
`define LROC_DSY_RESET        16'd64

// mode register bits
`define LROC_MODE_W           2
`define LROC_MODE_REQUEST     0
`define LROC_MODE_TREE        1

// status register bits
`define LROC_ST_LOCKED        0
`define LROC_ST_BUSY          1
`define LROC_ST_DESYNC        2
`define LROC_ST_STAMP_VALID   3
`define LROC_ST_BC_SYNCED     4
`define LROC_ST_TAGS_CHECKED  5
`define LROC_ST_MERGE_LOCKED  6

// chip ID register, with the tagged strap above the ID
`define LROC_CHIP_TAGGED      4
`define LROC_MERGE_FORWARD    0

// luminosity control and status bits
`define LROC_LUMI_CTRL_W      8
`define LROC_LUMI_EN          0
`define LROC_LUMI_K           7:4
`define LROC_LUMI_K_W         4
`define LROC_LUMI_K_MIN       4'd4
`define LROC_LUMI_ST_COUNTING 0
`define LROC_LUMI_ST_READOUT  1
`define LROC_LUMI_ST_SWEEP    2

`define LROC_CNT_W            16
`define LROC_CNT_EVENTS       12

`endif
