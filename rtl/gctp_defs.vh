// Shared widths, fields and register offsets, included inside module bodies.

// CROSSING SCHEDULE
localparam integer GCTP_PHASES = 10;
localparam integer GCTP_PHASE_W = 4;
localparam integer GCTP_SLOTS = 8;
localparam integer GCTP_SLOT_W = 3;
localparam integer GCTP_BCID_W = 12;
localparam integer GCTP_ORBIT_LHC = 3564;
localparam integer GCTP_LATENCY = 8;  // crossings, aligner output to timing word
localparam integer GCTP_DEC_XING = 3;  // veto results stable in local crossing n+3
localparam integer GCTP_DECIDE_BEFORE = 3;  // boundary decided at crossing ORBIT-3
localparam integer GCTP_HOLD_BEFORE = 4;  // host hold from crossing ORBIT-4
localparam integer GCTP_HOLD_AFTER = 6;  // to the end of crossing 5
localparam integer GCTP_SWAP_AFTER = 6;  // blk_swap held to the end of crossing 5

// TRIGGER SOURCES
localparam integer GCTP_EXT_INPUTS = 384;
localparam integer GCTP_SOURCES = 400;
localparam integer GCTP_SEL_W = 9;
localparam integer GCTP_SRC_RGEN = 384;
localparam integer GCTP_SRC_PGEN = 388;
localparam integer GCTP_SRC_CAL = 390;
localparam integer GCTP_RGENS = 4;
localparam integer GCTP_PGENS = 2;
localparam integer GCTP_INT_USED = 10;  // internal inputs 384 to 393
localparam integer GCTP_PORT_BITS = 32;
localparam integer GCTP_TAG_W = 12;
localparam integer GCTP_DELAY_W = 6;
localparam integer GCTP_DELAY_DEPTH = 64;

// TERMS AND ITEMS
localparam integer GCTP_TERM_SELS = 8;
localparam integer GCTP_TERM_ENTRIES = 256;
localparam integer GCTP_TERM_IDX_W = 8;
localparam integer GCTP_ITEM_TERMS = 4;
localparam integer GCTP_BGROUPS = 16;
localparam integer GCTP_TTYPE_W = 8;
localparam integer GCTP_PS_W = 32;  // 24-bit integer, 8-bit fraction
localparam integer GCTP_PS_FRAC_W = 8;
localparam integer GCTP_CUT_W = 25;
localparam integer GCTP_RND_W = 24;
localparam [31:0] GCTP_SEED_ZERO_FIX = 32'h6B8B4567;
localparam [31:0] GCTP_PS_SEED_STEP = 32'h9E3779B9;
localparam [31:0] GCTP_RGEN_SEED_RESET = 32'h2545F491;

// VETO
localparam integer GCTP_PART_W = 2;
localparam integer GCTP_BUCKETS = 4;
localparam integer GCTP_BUCKET_LIMIT_W = 6;
localparam integer GCTP_BUCKET_MAX = 32;
localparam integer GCTP_BUCKET_WIN_W = 16;
localparam integer GCTP_TICK_W = 17;
localparam integer GCTP_DEADTIME_W = 16;
localparam integer GCTP_VETO_SRCS = 7;
localparam integer GCTP_VETO_BUSY = 0;
localparam integer GCTP_VETO_READOUT = 1;
localparam integer GCTP_VETO_DEADTIME = 2;
localparam integer GCTP_VETO_BUCKET = 3;
localparam integer GCTP_VETO_ECR_GUARD = 4;
localparam integer GCTP_VETO_ONDEMAND = 5;
localparam integer GCTP_VETO_ORBIT = 6;

// HOT-ITEM RULE
localparam integer GCTP_HOT_COUNT_W = 16;
localparam integer GCTP_HOT_SHIFT_W = 4;
localparam integer GCTP_HOT_WINDOW_W = 4;
localparam integer GCTP_HOT_GROUP_W = 4;
localparam integer GCTP_HOT_ENABLE = 0;  // HOT_CTRL fields
localparam integer GCTP_HOT_GROUP_LO = 4;
localparam integer GCTP_HOT_SHIFT_LO = 8;
localparam integer GCTP_HOT_WINDOW_LO = 12;
localparam integer GCTP_HOT_CTRL_BITS = 16;
localparam integer GCTP_HOT_COMMIT_XING = 2;  // flags change in phase 0 of crossing c + 2
localparam [6:0] GCTP_MENU_GROUPS = 7'b0111110;  // LB_ARM groups that clear the rule

// PER-BUNCH TAV COUNTS
localparam integer GCTP_TAV_BIN_W = 32;
localparam integer GCTP_TAV_BINS_PER_WORD = 4;  // at most, fewer when a slot has fewer lanes
localparam integer GCTP_TAV_RD_LATENCY = 3;  // cycles from a closed-set read to its answer
localparam [24:0] GCTP_MON_TAV_BASE = 25'h1000000;

// TIMING WORD
localparam integer GCTP_TW_W = 16;
localparam integer GCTP_TW_L1A = 0;
localparam integer GCTP_TW_PART_LO = 1;
localparam integer GCTP_TW_TTYPE_LO = 3;
localparam integer GCTP_TW_BCR = 11;
localparam integer GCTP_TW_ECR = 12;
localparam integer GCTP_TW_CAL_LO = 13;
localparam integer GCTP_CAL_TYPE_W = 3;
localparam integer GCTP_L1ID_W = 32;
localparam integer GCTP_EVCNT_W = 24;
localparam integer GCTP_ECRCNT_W = 8;

// CONFIGURATION GROUPS (LB_ARM bits)
localparam integer GCTP_GROUPS = 7;
localparam integer GCTP_GRP_REGS = 0;
localparam integer GCTP_GRP_TERM_SELECT = 1;
localparam integer GCTP_GRP_TERM_TABLE = 2;
localparam integer GCTP_GRP_ITEM = 3;
localparam integer GCTP_GRP_PRESCALE = 4;
localparam integer GCTP_GRP_BUNCH_GROUP = 5;
localparam integer GCTP_GRP_HISTOGRAM = 6;

// STATUS BITS
localparam integer GCTP_STATUS_W = 11;
localparam integer GCTP_ST_PHASE_ERROR = 0;
localparam integer GCTP_ST_EARLY_ORBIT = 1;
localparam integer GCTP_ST_MISSING_ORBIT = 2;
localparam integer GCTP_ST_RELOCK = 3;
localparam integer GCTP_ST_ALIGN_ERROR = 4;
localparam integer GCTP_ST_BLOCK_CLOSED = 5;
localparam integer GCTP_ST_BOUNDARY_WAITING = 6;
localparam integer GCTP_ST_READOUT_OVERFLOW = 7;
localparam integer GCTP_ST_FREQ_DONE = 8;
localparam integer GCTP_ST_CLOSED_READY = 9;
localparam integer GCTP_ST_HOT_ITEM = 10;

// HOST BUS
localparam integer GCTP_AXIL_ADDR_W = 20;
localparam integer GCTP_HOST_ADDR_W = 18;  // word address, byte address bits 19:2
localparam integer GCTP_HOST_UNITS = 5;
localparam integer GCTP_HOST_MATRIX = 0;
localparam integer GCTP_HOST_BGRP = 1;
localparam integer GCTP_HOST_VETO = 2;
localparam integer GCTP_HOST_PRESCALE = 3;
localparam integer GCTP_HOST_HOT = 4;
localparam integer GCTP_AXI_ADDR_W = 25;
localparam integer GCTP_AXI_DATA_W = 64;
localparam integer GCTP_AXI_ID_W = 4;
localparam integer GCTP_AXIS_W = 128;

// REGISTER MAP (byte addresses)
localparam [19:0] GCTP_REG_ID = 20'h00000;
localparam [19:0] GCTP_REG_BUILD = 20'h00004;
localparam [19:0] GCTP_REG_STATUS = 20'h00008;
localparam [19:0] GCTP_REG_IRQ_MASK = 20'h0000C;
localparam [19:0] GCTP_REG_SCRATCH = 20'h00010;
localparam [19:0] GCTP_REG_TIM_CTRL = 20'h00100;
localparam [19:0] GCTP_REG_TIM_STATUS = 20'h00104;
localparam [19:0] GCTP_REG_ORBIT_NUMBER = 20'h00108;
localparam [19:0] GCTP_REG_PHASE_ERRORS = 20'h0010C;
localparam [19:0] GCTP_REG_EARLY_ORBITS = 20'h00110;
localparam [19:0] GCTP_REG_MISSING_ORBITS = 20'h00114;
localparam [19:0] GCTP_REG_RELOCKS = 20'h00118;
localparam [19:0] GCTP_REG_CROSSING = 20'h0011C;
localparam [19:0] GCTP_REG_BCR_CTRL = 20'h00120;
localparam [19:0] GCTP_REG_ECR_CTRL = 20'h00130;  // + 0x10 per partition
localparam [19:0] GCTP_REG_ECR_PERIOD = 20'h00134;
localparam [19:0] GCTP_REG_ECR_GUARD = 20'h00138;
localparam [19:0] GCTP_REG_L1ID = 20'h0013C;
localparam [19:0] GCTP_REG_ECR_STRIDE = 20'h00010;
localparam [19:0] GCTP_REG_LB_CTRL = 20'h00180;
localparam [19:0] GCTP_REG_LB_ORBITS = 20'h00184;
localparam [19:0] GCTP_REG_LB_CMD = 20'h00188;
localparam [19:0] GCTP_REG_LB_ARM = 20'h0018C;
localparam [19:0] GCTP_REG_LB_STATUS = 20'h00190;
localparam [19:0] GCTP_REG_LB_NUMBER = 20'h00194;
localparam [19:0] GCTP_REG_LB_CLOSED_NUMBER = 20'h00198;
localparam [19:0] GCTP_REG_LB_CLOSED_FIRST_ORBIT = 20'h0019C;
localparam [19:0] GCTP_REG_LB_CLOSED_ORBITS = 20'h001A0;
localparam [19:0] GCTP_REG_ALIGN_CFG = 20'h00200;  // + 0x10 per port
localparam [19:0] GCTP_REG_ALIGN_MASK = 20'h00204;
localparam [19:0] GCTP_REG_ALIGN_ERRORS0 = 20'h00208;
localparam [19:0] GCTP_REG_ALIGN_ERRORS1 = 20'h0020C;
localparam [19:0] GCTP_REG_ALIGN_STRIDE = 20'h00010;
localparam [19:0] GCTP_REG_ALIGN_ERRFLAGS = 20'h002C0;
localparam [19:0] GCTP_REG_RGEN_SEED = 20'h00300;  // + 0x8 per generator
localparam [19:0] GCTP_REG_RGEN_THRESH = 20'h00304;
localparam [19:0] GCTP_REG_PGEN_PERIOD = 20'h00320;  // + 0x8 per generator
localparam [19:0] GCTP_REG_PGEN_START = 20'h00324;
localparam [19:0] GCTP_REG_GEN_STRIDE = 20'h00008;
localparam [19:0] GCTP_REG_PART_CTRL = 20'h00400;  // + 0x40 per partition
localparam [19:0] GCTP_REG_PART_BUSY_MASK = 20'h00404;
localparam [19:0] GCTP_REG_PART_DEADTIME = 20'h00408;
localparam [19:0] GCTP_REG_PART_ONDEMAND = 20'h0040C;
localparam [19:0] GCTP_REG_PART_BUCKET = 20'h00410;  // + 0x4 per bucket
localparam [19:0] GCTP_REG_PART_STRIDE = 20'h00040;
localparam [19:0] GCTP_REG_PORT_PARTITION = 20'h00500;  // + 0x4 per 16 ports
localparam [19:0] GCTP_REG_PS_SEED = 20'h00600;  // + 0x4 per lane, prescaler table
localparam [19:0] GCTP_REG_CAL_CTRL = 20'h00800;
localparam [19:0] GCTP_REG_CAL_TURN = 20'h00804;
localparam [19:0] GCTP_REG_CAL_ENABLE = 20'h00808;
localparam [19:0] GCTP_REG_RO_CTRL = 20'h00880;
localparam [19:0] GCTP_REG_RO_STATUS = 20'h00884;
localparam [19:0] GCTP_REG_FREQ_GATE = 20'h00900;
localparam [19:0] GCTP_REG_FREQ_COUNT = 20'h00904;
localparam [19:0] GCTP_REG_FREQ_STATUS = 20'h00908;
localparam [19:0] GCTP_REG_BUSY_MON_CTRL = 20'h0090C;
localparam [19:0] GCTP_REG_BUSY_FRACTION = 20'h00980;  // + 0x4 per port
localparam [19:0] GCTP_REG_HIST_SEL = 20'h00A00;  // + 0x4 per channel
localparam [19:0] GCTP_REG_MON_STATUS = 20'h00B00;
localparam [19:0] GCTP_REG_SA_CTRL = 20'h00C00;  // stand-alone build only
localparam [19:0] GCTP_REG_SA_UPSTREAM = 20'h00C04;
localparam [19:0] GCTP_REG_SA_BUSY_THRESH = 20'h00C08;
localparam [19:0] GCTP_REG_SA_STATUS = 20'h00C0C;
localparam [19:0] GCTP_REG_SA_UP_ERRORS = 20'h00C10;
localparam [19:0] GCTP_REG_SA_UP_DROPPED = 20'h00C14;
localparam [19:0] GCTP_REG_SA_PATTERN_CTRL = 20'h00C20;
localparam [19:0] GCTP_REG_SA_PATTERN_RANGE = 20'h00C24;
localparam [19:0] GCTP_REG_HOT_CTRL = 20'h00D00;
localparam [19:0] GCTP_REG_HOT_FLAG = 20'h00D80;  // + 0x4 per 32 items, hot-item unit
localparam [19:0] GCTP_REG_HOT_MASK = 20'h00E00;  // + 0x4 per 32 items, hot-item unit

// TABLE REGIONS (byte addresses)
localparam [19:0] GCTP_TAB_TERM_SELECT = 20'h10000;
localparam [19:0] GCTP_TAB_TERM_TABLE = 20'h20000;
localparam [19:0] GCTP_TAB_ITEM_TERMS = 20'h30000;
localparam [19:0] GCTP_TAB_ITEM_ENABLE = 20'h31000;
localparam [19:0] GCTP_TAB_ITEM_BGMASK = 20'h32000;
localparam [19:0] GCTP_TAB_ITEM_OUTPUT = 20'h33000;
localparam [19:0] GCTP_TAB_ITEM_PRESCALE = 20'h34000;
localparam [19:0] GCTP_TAB_ITEM_PSMODE = 20'h35000;
localparam [19:0] GCTP_TAB_ITEM_CUT = 20'h36000;
localparam [19:0] GCTP_TAB_HOT_THRESH = 20'h37000;
localparam [19:0] GCTP_TAB_BUNCH_GROUP = 20'h40000;
localparam [19:0] GCTP_TAB_PATTERN = 20'h50000;

// RESET VALUES AND IDENTITY
localparam [31:0] GCTP_ID_VALUE = 32'h47435450;
localparam [3:0] GCTP_RELOCK_RESET = 4'd3;
localparam [23:0] GCTP_LB_ORBITS_RESET = 24'd1;
localparam [23:0] GCTP_FREQ_GATE_RESET = 24'd4096;
localparam [4:0] GCTP_BUSY_MON_RESET = 5'd12;
localparam [31:0] GCTP_SA_BUSY_THRESH_RESET = 32'h0000_5010;  // 16 records, 80 slots

// STAND-ALONE BUILD
localparam integer GCTP_SA_UNITS = 2;  // host units behind the stand-alone decode
localparam integer GCTP_SA_SLAVE = 0;
localparam integer GCTP_SA_PATTERN = 1;
localparam integer GCTP_PATTERN_ENTRIES = 256;
localparam integer GCTP_PATTERN_PORTS = 8;
