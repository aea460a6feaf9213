// Toile-FEC widths, fields and encodings

// Block configuration
localparam TF_ENGINES = 4;
localparam TF_MAP_UNITS = 8;
localparam TF_QUEUES = 8;
localparam TF_QUEUE_WIDTH = 3;
localparam TF_K_MAX = 8960;
localparam TF_K_MIN = 40;
localparam TF_K_WIDTH = 14;
localparam TF_WINDOW_LENGTH = 32;
localparam TF_SHORT_SUBBLOCK_MAX = 128;
localparam TF_SHORT_WINDOW_LENGTH = 64;
localparam TF_SUBBLOCK_MAX = TF_K_MAX / TF_MAP_UNITS;
localparam TF_SUBBLOCK_ADDR_WIDTH = 11;
localparam TF_BOUNDARY_VECTORS = 304;
localparam TF_TAIL_STEPS = 4;

// Fixed-point formats, four fractional bits each
localparam TF_FRAC_BITS = 4;
localparam TF_LLR_WIDTH = 8;
localparam TF_EXT_WIDTH = 9;
localparam TF_METRIC_WIDTH = 13;
localparam TF_LLR_STAGE_WIDTH = 15;
localparam TF_BRANCH_WIDTH = 11;
localparam TF_STATES = 16;
localparam TF_LLR_MAX = 127;
localparam TF_EXT_MAX = 255;
localparam TF_KNOWN_STATE_OFFSET = 1024;

// Codes
localparam TF_CODE_LTE = 1'b0;
localparam TF_CODE_CCSDS = 1'b1;

// Max* correction modes
localparam TF_CORR_WIDTH = 2;
localparam TF_CORR_MAXLOG = 2'd0;
localparam TF_CORR_CONSTANT = 2'd1;
localparam TF_CORR_BESTFIT = 2'd2;

// Extrinsic scale, unsigned with four fractional bits
localparam TF_SCALE_WIDTH = 5;
localparam TF_SCALE_ONE = 5'd16;

// Early termination modes
localparam TF_ET_WIDTH = 2;
localparam TF_ET_OFF = 2'd0;
localparam TF_ET_CRC = 2'd1;
localparam TF_ET_STABLE = 2'd2;
localparam TF_ET_BOTH = 2'd3;

// CRC
localparam TF_CRC_WIDTH = 24;
localparam TF_CRC_LEN_WIDTH = 5;

// Iteration caps, in full iterations
localparam TF_ITER_WIDTH = 4;
localparam TF_HALF_ITER_WIDTH = 5;

// AXI4 master and AXI4-Lite slave
localparam TF_AXI_ADDR_WIDTH = 40;
localparam TF_AXI_DATA_WIDTH = 256;
localparam TF_AXI_STRB_WIDTH = 32;
localparam TF_AXI_ID_WIDTH = 4;
localparam TF_AXI_USER_WIDTH = 3;
localparam TF_AXI_BEAT_BYTES = 32;
localparam TF_AXI_MAX_BURST = 16;
localparam TF_AXIL_ADDR_WIDTH = 16;
localparam TF_AXIL_DATA_WIDTH = 32;
localparam TF_AXI_RESP_OKAY = 2'b00;
localparam TF_AXI_RESP_SLVERR = 2'b10;
localparam TF_AXI_RESP_DECERR = 2'b11;

// DMA clients and AXI IDs, one ID per client
localparam TF_DMA_CLIENTS = 9;
localparam TF_DMA_CLIENT_WIDTH = 4;
localparam TF_DMA_CLIENT_QM = 4'd0;
localparam TF_DMA_CLIENT_LOAD = 4'd1;
localparam TF_DMA_CLIENT_OUT = 4'd2;
localparam TF_DMA_CLIENT_ENC = 4'd3;
localparam TF_DMA_CLIENT_TABLE0 = 4'd4;
localparam TF_DMA_CLIENT_DEMAP = 4'd8;
localparam TF_DMA_LEN_WIDTH = 12;
localparam TF_DMA_REGION_WINDOW = 1'b0;
localparam TF_DMA_REGION_HARQ = 1'b1;
localparam TF_DMA_STATUS_WIDTH = 2;
localparam TF_DMA_STATUS_OK = 2'd0;
localparam TF_DMA_STATUS_REGION = 2'd1;
localparam TF_DMA_STATUS_BUS = 2'd2;

// Output unit, export tile in sub-block steps and row ring in 32-byte rows
localparam TF_OUT_TILE_STEPS = 256;
localparam TF_OUT_RING_ROWS = 256;

// Completion statuses
localparam TF_STATUS_WIDTH = 4;
localparam TF_STATUS_OK = 4'd0;
localparam TF_STATUS_CRC_FAIL = 4'd1;
localparam TF_STATUS_BAD_DESCRIPTOR = 4'd2;
localparam TF_STATUS_TABLE = 4'd3;
localparam TF_STATUS_WINDOW = 4'd4;
localparam TF_STATUS_HARQ = 4'd5;
localparam TF_STATUS_BUS = 4'd6;
localparam TF_STATUS_ABORTED = 4'd7;

// Descriptor, 64 bytes as sixteen 32-bit words
localparam TF_DESC_BYTES = 64;
localparam TF_DESC_WIDTH = 512;
localparam TF_DESC_WORDS = 16;

// Word 0 fields
localparam TF_D0_OP_LSB = 0;
localparam TF_D0_OP_WIDTH = 2;
localparam TF_D0_CODE_BIT = 2;
localparam TF_D0_ILV_BIT = 3;
localparam TF_D0_REUSE_BIT = 4;
localparam TF_D0_FORMAT_LSB = 5;
localparam TF_D0_FORMAT_WIDTH = 2;
localparam TF_D0_MOD_LSB = 8;
localparam TF_D0_MOD_WIDTH = 3;
localparam TF_D0_HARQ_LSB = 11;
localparam TF_D0_HARQ_WIDTH = 2;
localparam TF_D0_EXPORT_BIT = 13;
localparam TF_D0_ET_LSB = 14;
localparam TF_D0_ET_WIDTH = 2;
localparam TF_D0_ITER_LSB = 16;
localparam TF_D0_ITER_WIDTH = 4;

// Operations
localparam TF_OP_DECODE = 2'd0;
localparam TF_OP_ENCODE = 2'd1;
localparam TF_OP_DEMAP = 2'd2;

// Interleaver modes
localparam TF_ILV_QPP = 1'b0;
localparam TF_ILV_TABLE = 1'b1;

// Input formats
localparam TF_FORMAT_CIRCULAR = 2'd0;
localparam TF_FORMAT_NATURAL = 2'd1;
localparam TF_FORMAT_SYMBOLS = 2'd2;

// HARQ modes
localparam TF_HARQ_NONE = 2'd0;
localparam TF_HARQ_COMBINE = 2'd1;
localparam TF_HARQ_STORE = 2'd2;

// Word indices of the other fields
localparam TF_DW_K = 1;
localparam TF_DW_E = 2;
localparam TF_DW_K0 = 3;
localparam TF_DW_QPP = 4;
localparam TF_DW_TAG = 5;
localparam TF_DW_IN_LO = 6;
localparam TF_DW_IN_HI = 7;
localparam TF_DW_OUT_LO = 8;
localparam TF_DW_OUT_HI = 9;
localparam TF_DW_LLR_LO = 10;
localparam TF_DW_LLR_HI = 11;
localparam TF_DW_TABLE_LO = 12;
localparam TF_DW_TABLE_HI = 13;
localparam TF_DW_HARQ_IN = 14;
localparam TF_DW_HARQ_OUT = 15;
localparam TF_D1_FILLER_LSB = 16;
localparam TF_E_WIDTH = 20;
localparam TF_K0_WIDTH = 15;
localparam TF_QPP_F2_LSB = 16;
localparam TF_HARQ_OFFSET_WIDTH = 24;

// Completion record, 32 bytes as eight 32-bit words
localparam TF_CPL_BYTES = 32;
localparam TF_CPL_WIDTH = 256;
localparam TF_C0_STATUS_LSB = 0;
localparam TF_C0_QUEUE_LSB = 8;
localparam TF_C0_HALF_ITER_LSB = 16;
localparam TF_C0_PHASE_BIT = 31;

// Register pages
localparam TF_PAGE_BYTES = 4096;
localparam TF_PAGE_PRIV = 0;

// Privileged page, global registers
localparam TF_REG_ID = 12'h000;
localparam TF_REG_CONFIG = 12'h004;
localparam TF_REG_CTRL = 12'h008;
localparam TF_REG_STATUS = 12'h00C;
localparam TF_REG_DRR_QUANTUM = 12'h010;
localparam TF_REG_HALF_ITER_COST = 12'h014;
localparam TF_REG_CORRECTION_CLAMP = 12'h018;
localparam TF_ID_VALUE = 32'h5446_0001;

// Half-iteration cost at reset
localparam TF_HALF_ITER_COST_RESET = 8'd65;

// Fixed part of the load-path charge, in cycles
localparam TF_LOAD_PATH_FIXED = 256;

// Privileged page, per-queue block at 0x100 + 0x100 * queue
localparam TF_PQ_BASE = 12'h100;
localparam TF_PQ_STRIDE = 12'h100;
localparam TF_PQ_WIN_BASE_LO = 8'h00;
localparam TF_PQ_WIN_BASE_HI = 8'h04;
localparam TF_PQ_WIN_LIMIT_LO = 8'h08;
localparam TF_PQ_WIN_LIMIT_HI = 8'h0C;
localparam TF_PQ_HARQ_BASE_LO = 8'h10;
localparam TF_PQ_HARQ_BASE_HI = 8'h14;
localparam TF_PQ_HARQ_LIMIT_LO = 8'h18;
localparam TF_PQ_HARQ_LIMIT_HI = 8'h1C;
localparam TF_PQ_SCHED = 8'h20;
localparam TF_PQ_DECODE = 8'h24;
localparam TF_PQ_CRC_POLY = 8'h28;
localparam TF_PQ_CRC_LENGTH = 8'h2C;
localparam TF_PQ_CRC_INIT = 8'h30;
localparam TF_PQ_COLPERM = 8'h40;
localparam TF_COLPERM_REGS = 8;

// Tenant page, one per queue at 0x1000 * (queue + 1)
localparam TF_TQ_DESC_BASE_LO = 12'h000;
localparam TF_TQ_DESC_BASE_HI = 12'h004;
localparam TF_TQ_DESC_SIZE = 12'h008;
localparam TF_TQ_DESC_TAIL = 12'h00C;
localparam TF_TQ_DESC_HEAD = 12'h010;
localparam TF_TQ_CPL_BASE_LO = 12'h014;
localparam TF_TQ_CPL_BASE_HI = 12'h018;
localparam TF_TQ_CPL_SIZE = 12'h01C;
localparam TF_TQ_CPL_TAIL = 12'h020;
localparam TF_TQ_CPL_HEAD = 12'h024;
localparam TF_TQ_IRQ_ENABLE = 12'h028;
localparam TF_TQ_IRQ_STATUS = 12'h02C;
localparam TF_TQ_CTRL = 12'h030;
localparam TF_TQ_STATUS = 12'h034;
localparam TF_TQ_STAT_JOBS_LO = 12'h040;
localparam TF_TQ_STAT_JOBS_HI = 12'h044;
localparam TF_TQ_STAT_ITERS_LO = 12'h048;
localparam TF_TQ_STAT_ITERS_HI = 12'h04C;
localparam TF_TQ_STAT_CRC_FAIL_LO = 12'h050;
localparam TF_TQ_STAT_CRC_FAIL_HI = 12'h054;
localparam TF_TQ_STAT_CYCLES_LO = 12'h058;
localparam TF_TQ_STAT_CYCLES_HI = 12'h05C;

// Queue control and status bits
localparam TF_QCTRL_ENABLE_BIT = 0;
localparam TF_QCTRL_DRAIN_BIT = 1;
localparam TF_QCTRL_RESET_BIT = 2;
localparam TF_QSTAT_ENABLED_BIT = 0;
localparam TF_QSTAT_DRAIN_DONE_BIT = 1;
localparam TF_QSTAT_RESET_BUSY_BIT = 2;
localparam TF_QSTAT_ERROR_BIT = 3;
localparam TF_QSTAT_IDLE_BIT = 4;
localparam TF_QSTAT_RESET_DONE_BIT = 5;
localparam TF_QSTAT_CAUSE_LSB = 8;
localparam TF_QSTAT_INFLIGHT_LSB = 16;

// Queue error causes
localparam TF_QERR_NONE = 2'd0;
localparam TF_QERR_DESC_RING = 2'd1;
localparam TF_QERR_CPL_RING = 2'd2;
localparam TF_QERR_BUS = 2'd3;

// Interrupt bits
localparam TF_IRQ_COMPLETION_BIT = 0;
localparam TF_IRQ_ERROR_BIT = 1;
localparam TF_IRQ_DONE_BIT = 2;

// Job handle, queue and entry of the queue's job table in tf_qm
localparam TF_JOB_ENTRY_WIDTH = 4;
localparam TF_JOB_ENTRIES = 16;
localparam TF_JOB_HANDLE_WIDTH = TF_QUEUE_WIDTH + TF_JOB_ENTRY_WIDTH;

// Per-queue settings snapshot copied into every job at dispatch
localparam TF_SET_CORR_LSB = 0;
localparam TF_SET_SCALE_LSB = 2;
localparam TF_SET_ITER_LSB = 7;
localparam TF_SET_LATENCY_BIT = 11;
localparam TF_SET_CRC_POLY_LSB = 12;
localparam TF_SET_CRC_LEN_LSB = 36;
localparam TF_SET_CRC_INIT_LSB = 41;
localparam TF_SET_COLPERM_LSB = 65;
localparam TF_SET_WIDTH = 65 + 32 * 5;

// Job word passed from tf_qm to the scheduler and the units
localparam TF_JOB_HANDLE_LSB = 0;
localparam TF_JOB_DESC_LSB = TF_JOB_HANDLE_WIDTH;
localparam TF_JOB_SET_LSB = TF_JOB_DESC_LSB + TF_DESC_WIDTH;
localparam TF_JOB_WIDTH = TF_JOB_SET_LSB + TF_SET_WIDTH;

// MAP unit interface
localparam TF_MAP_READ_LATENCY = 4;
localparam TF_POSITION_WIDTH = 14;
localparam TF_MAP_TAG_WIDTH = 2 * TF_POSITION_WIDTH;
localparam TF_MAP_STEP_WIDTH = 11;
localparam TF_METRIC_VECTOR_WIDTH = TF_STATES * TF_METRIC_WIDTH;

// Job handle fields
localparam TF_HANDLE_ENTRY_LSB = 0;
localparam TF_HANDLE_QUEUE_LSB = TF_JOB_ENTRY_WIDTH;
