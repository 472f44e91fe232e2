// Capuchin-NTT shared widths, formats and codes.

// BUILD SIZE
localparam integer CPN_WORD_W = 256;  // element bits
localparam integer CPN_LANES = 16;  // butterflies, T
localparam integer CPN_LOG_LANES = 4;
localparam integer CPN_LOG_TILE = 14;  // on-chip sub-transform
localparam integer CPN_POS_W = 14;  // position in a tile
localparam integer CPN_CW_W = 13;  // cbuf word index, two positions a word
localparam integer CPN_LOG_N_MIN = 5;
localparam integer CPN_LOG_N_MAX = 28;
localparam integer CPN_MU_W = 257;  // floor(4^k / p) needs k + 1 bits
localparam integer CPN_K_W = 9;
localparam integer CPN_ECC_W = 288;  // element with four (72,64) codes
localparam integer CPN_TENTRY_W = 14;  // twiddle entry index

// BUFFER GEOMETRY
localparam integer CPN_CB_BANKS = 32;  // per half, 2T
localparam integer CPN_CB_DEPTH = 256;
localparam integer CPN_CB_WORD_W = 576;  // two coded elements
localparam integer CPN_TB_BANKS = 16;
localparam integer CPN_TB_DEPTH = 1024;
localparam integer CPN_STREAM_WORDS = 16;  // one 1 KB burst
localparam integer CPN_GATHER_WORDS = 32;  // one double-cycle or drain gather

// FIXED LATENCIES
localparam integer CPN_CB_RD_LAT = 8;  // compute read command to first lane pair
localparam integer CPN_TB_RD_LAT = 5;  // twiddle read command to lane data
localparam integer CPN_CB_SR_LAT = 8;  // stream read command to gather data
localparam integer CPN_CB_WB_LAT = 3;  // second result to the first compute read that sees it
localparam integer CPN_CB_XMOVE_LAT = 10;  // transpose move: xm_start to its last tbuf write, past one a move
localparam integer CPN_PE_LAT = 30;  // lane input to lane output

// AXI4 MANAGERS
localparam integer CPN_AXI_ADDR_W = 48;
localparam integer CPN_AXI_DATA_W = 512;
localparam integer CPN_AXI_STRB_W = 64;
localparam integer CPN_AXI_ID_W = 4;
localparam integer CPN_AXI_LEN_W = 8;
localparam integer CPN_AXI_SLOTS = 16;  // outstanding bursts per port and direction
localparam [2:0] CPN_AXI_SIZE_64B = 3'd6;
localparam [1:0] CPN_AXI_BURST_INCR = 2'b01;
localparam [1:0] CPN_RESP_OKAY = 2'b00;
localparam [1:0] CPN_RESP_EXOKAY = 2'b01;
localparam [1:0] CPN_RESP_SLVERR = 2'b10;
localparam [1:0] CPN_RESP_DECERR = 2'b11;

// AXI4-LITE SUBORDINATE
localparam integer CPN_LITE_ADDR_W = 12;
localparam integer CPN_LITE_DATA_W = 32;

// DESCRIPTOR, 128 BYTES, BIT OFFSETS IN THE LITTLE-ENDIAN IMAGE
localparam integer CPN_DESC_W = 1024;
localparam integer CPN_D_DIR = 0;  // 0 forward, 1 inverse
localparam integer CPN_D_COSET = 1;
localparam integer CPN_D_ORDER = 2;  // 0 natural, 1 bit-reversed output
localparam integer CPN_D_KEEP = 3;  // twiddle table unchanged since the previous job
localparam integer CPN_D_CTX_LSB = 4;
localparam integer CPN_D_CTX_W = 2;
localparam integer CPN_D_LOGN_LSB = 8;
localparam integer CPN_D_LOGN_W = 5;
localparam integer CPN_D_TAG_LSB = 16;
localparam integer CPN_D_TAG_W = 16;
localparam integer CPN_D_BATCH_LSB = 32;
localparam integer CPN_D_BATCH_W = 32;
localparam integer CPN_D_SRC_LSB = 64;
localparam integer CPN_D_SCR_LSB = 128;
localparam integer CPN_D_DST_LSB = 192;
localparam integer CPN_D_TWD_LSB = 256;
localparam integer CPN_D_CST_LSB = 320;
localparam integer CPN_D_ADDR_W = 64;  // bits 63:48 of each address must be zero
localparam integer CPN_D_NINV_LSB = 512;

// COMPLETION RECORD, 64 BYTES
localparam integer CPN_CPL_W = 512;
localparam integer CPN_C_TAG_LSB = 0;
localparam integer CPN_C_STATUS_LSB = 16;
localparam integer CPN_C_STATUS_W = 8;
localparam integer CPN_C_PHASE = 24;
localparam integer CPN_C_INDEX_LSB = 32;  // descriptor ring index
localparam integer CPN_C_RETRIES_LSB = 64;
localparam integer CPN_C_CORRECTED_LSB = 96;
localparam integer CPN_C_CYCLES_LSB = 128;  // 64 bits
localparam integer CPN_C_FLAGS_LSB = 192;
localparam integer CPN_C_FAIL_TILE_LSB = 224;

// COMPLETION STATUS
localparam [7:0] CPN_ST_OK = 8'd0;
localparam [7:0] CPN_ST_BAD_DESC = 8'd1;
localparam [7:0] CPN_ST_BAD_INPUT = 8'd2;  // input or coset factor not below p
localparam [7:0] CPN_ST_BAD_TABLE = 8'd3;  // twiddle entry not below p
localparam [7:0] CPN_ST_RETRY_LIMIT = 8'd4;
localparam [7:0] CPN_ST_ABORTED = 8'd5;
localparam [7:0] CPN_ST_FETCH_ERROR = 8'd6;  // descriptor read not OKAY
localparam [7:0] CPN_ST_CONST_ERROR = 8'd7;  // held p, mu, k or N^-1 failed its check
localparam [7:0] CPN_ST_DESC_ERROR = 8'd8;  // held descriptor failed its check
localparam [7:0] CPN_ST_RECORD_ERROR = 8'd9;  // completion record failed its check
localparam [7:0] CPN_ST_ESCAPED = 8'd10;  // a write left a port different from the shadow's

// ERROR FLAG BITS, COMPLETION RECORD AND ERROR RECORD
localparam integer CPN_ERRF_W = 16;
localparam integer CPN_EF_ECC_CORR = 0;
localparam integer CPN_EF_ECC_UNCORR = 1;
localparam integer CPN_EF_RESIDUE = 2;
localparam integer CPN_EF_RANGE = 3;  // lane result not below p
localparam integer CPN_EF_NTT_CHECK = 4;
localparam integer CPN_EF_XPOSE_CHECK = 5;
localparam integer CPN_EF_LOCKSTEP = 6;
localparam integer CPN_EF_RRESP = 7;
localparam integer CPN_EF_BRESP = 8;
localparam integer CPN_EF_INPUT = 9;
localparam integer CPN_EF_TABLE = 10;
localparam integer CPN_EF_CONST = 11;  // held p, mu, k or N^-1 check bits
localparam integer CPN_EF_DESC = 12;

// ERROR RECORD, FOUR REGISTER WORDS
localparam integer CPN_ER_W = 128;
localparam integer CPN_E_TAG_LSB = 0;
localparam integer CPN_E_KIND_LSB = 16;  // flag bit number
localparam integer CPN_E_PASS_LSB = 20;
localparam integer CPN_E_RETRY_LSB = 24;
localparam integer CPN_E_TILE_LSB = 32;
localparam integer CPN_E_INDEX_LSB = 64;
localparam integer CPN_E_FINAL = 96;  // record ends the job
localparam integer CPN_E_CORRUPT = 97;  // record failed its check in the FIFO
localparam integer CPN_E_ESCAPED = 98;  // TILE and ADDR_HI give the address of a write that left
localparam integer CPN_E_ADDR_HI_LSB = 112;
localparam integer CPN_ERR_FIFO_DEPTH = 16;

// PASSES
localparam [3:0] CPN_PASS_NTT = 4'd0;  // on-chip job
localparam [3:0] CPN_PASS_T0 = 4'd1;
localparam [3:0] CPN_PASS_S1 = 4'd2;
localparam [3:0] CPN_PASS_S2 = 4'd3;
localparam [3:0] CPN_PASS_S3 = 4'd4;
localparam [3:0] CPN_PASS_T3 = 4'd5;

// DECOMPOSED PASS LAYOUTS AND MULTIPLIES
localparam [1:0] CPN_DST_LINEAR = 2'd0;
localparam [1:0] CPN_DST_TILED = 2'd1;
localparam [1:0] CPN_DST_BITREV_ROWS = 2'd2;
localparam [1:0] CPN_MULT_NONE = 2'd0;
localparam [1:0] CPN_MULT_NINV = 2'd1;
localparam [1:0] CPN_MULT_COSET = 2'd2;
localparam [1:0] CPN_MULT_STEP2 = 2'd3;
localparam integer CPN_STEP2_OFFSET = 262144;  // Step 2 factors after the twiddle table
localparam [2:0] CPN_RDK_FILL = 3'd0;  // read command kind, fill chunk of a row tile
localparam [2:0] CPN_RDK_STAGE = 3'd4;  // read command kind, transpose tile staging
localparam integer CPN_TB_XR_LAT = 4;  // transposed drain read to data

// WRITER STEPS FOR THE SECDED TAG
localparam integer CPN_STEP_W = 5;
localparam [4:0] CPN_STEP_STAGE0 = 5'd0;  // stage r writes step r
localparam [4:0] CPN_STEP_FILL = 5'd16;
localparam [4:0] CPN_STEP_STAGING = 5'd17;
localparam [4:0] CPN_STEP_XPOSE = 5'd18;
localparam [4:0] CPN_STEP_TABLE = 5'd19;

// PE OPERATIONS AND SOURCES
localparam CPN_OP_BFLY = 1'b0;  // (u + w v, u - w v)
localparam CPN_OP_MUL = 1'b1;  // (a b, -)
localparam [1:0] CPN_SRC_COMPUTE = 2'd0;
localparam [1:0] CPN_SRC_FILL = 2'd1;
localparam [1:0] CPN_SRC_DRAIN = 2'd2;

// PE TAG, CARRIED UNCHANGED FROM ISSUE TO RESULT
localparam integer CPN_PT_W = 48;
localparam integer CPN_PT_DEST_LSB = 0;  // CPN_DEST_*
localparam integer CPN_PT_SECOND = 2;  // second cycle of a double-cycle
localparam integer CPN_PT_HALF = 3;
localparam integer CPN_PT_WORD_LSB = 4;  // 13-bit base word
localparam integer CPN_PT_SHIFT_LSB = 17;  // 4-bit lowest varying word bit
localparam integer CPN_PT_SPAN_LSB = 21;  // 3-bit span bit in the local index
localparam integer CPN_PT_STEP_LSB = 24;  // 5-bit writer step
localparam integer CPN_PT_SLOT_LSB = 29;  // 2-bit tile window slot
localparam integer CPN_PT_AUX_LSB = 31;  // 17 bits owned by the destination
localparam [1:0] CPN_DEST_CBUF = 2'd0;  // compute write-back
localparam [1:0] CPN_DEST_FILL = 2'd1;  // fill product into cbuf
localparam [1:0] CPN_DEST_DRAIN = 2'd2;  // drain product to cpn_wr
localparam [1:0] CPN_DEST_STAGE = 2'd3;  // transpose staging product

// REGISTER MAP, BYTE OFFSETS
localparam [11:0] CPN_R_ID = 12'h000;
localparam [11:0] CPN_R_CTRL = 12'h004;
localparam [11:0] CPN_R_STATUS = 12'h008;
localparam [11:0] CPN_R_RETRY_LIMIT = 12'h00C;
localparam [11:0] CPN_R_IRQ_STATUS = 12'h010;
localparam [11:0] CPN_R_IRQ_ENABLE = 12'h014;
localparam [11:0] CPN_R_DRING_BASE_LO = 12'h020;
localparam [11:0] CPN_R_DRING_BASE_HI = 12'h024;
localparam [11:0] CPN_R_DRING_LOG_SIZE = 12'h028;
localparam [11:0] CPN_R_DRING_TAIL = 12'h02C;  // doorbell
localparam [11:0] CPN_R_DRING_HEAD = 12'h030;
localparam [11:0] CPN_R_CRING_BASE_LO = 12'h040;
localparam [11:0] CPN_R_CRING_BASE_HI = 12'h044;
localparam [11:0] CPN_R_CRING_LOG_SIZE = 12'h048;
localparam [11:0] CPN_R_CRING_HEAD = 12'h04C;  // software consumer index
localparam [11:0] CPN_R_CRING_TAIL = 12'h050;
localparam [11:0] CPN_R_JOBS_OK = 12'h060;
localparam [11:0] CPN_R_JOBS_FAILED = 12'h064;
localparam [11:0] CPN_R_ECC_CORRECTED = 12'h068;
localparam [11:0] CPN_R_TILE_RETRIES = 12'h06C;
localparam [11:0] CPN_R_BUSY_CYCLES_LO = 12'h070;
localparam [11:0] CPN_R_BUSY_CYCLES_HI = 12'h074;
localparam [11:0] CPN_R_ERR_LEVEL = 12'h080;
localparam [11:0] CPN_R_ERR_W0 = 12'h084;
localparam [11:0] CPN_R_ERR_W1 = 12'h088;
localparam [11:0] CPN_R_ERR_W2 = 12'h08C;
localparam [11:0] CPN_R_ERR_W3 = 12'h090;
localparam [11:0] CPN_R_ERR_POP = 12'h094;
localparam [11:0] CPN_R_CTX_BASE = 12'h100;
localparam [11:0] CPN_R_CTX_STRIDE = 12'h080;
localparam [6:0] CPN_R_CTX_P = 7'h00;  // eight words, little-endian
localparam [6:0] CPN_R_CTX_MU = 7'h20;  // nine words, bit 256 in the ninth
localparam [6:0] CPN_R_CTX_K = 7'h44;  // read-only, bit length of p
localparam [6:0] CPN_R_CTX_VALID = 7'h48;
localparam [31:0] CPN_ID_VALUE = 32'h43504E01;

// CONTROL AND STATUS FIELDS
localparam integer CPN_CTRL_ENABLE = 0;
localparam integer CPN_CTRL_ABORT = 1;
localparam integer CPN_CTRL_SOFT_RESET = 2;
localparam integer CPN_STAT_BUSY = 0;
localparam integer CPN_STAT_RESETTING = 1;
localparam integer CPN_STAT_ERR_PENDING = 2;
localparam integer CPN_STAT_ERR_OVERFLOW = 3;
localparam integer CPN_STAT_CRING_FULL = 4;
localparam integer CPN_STAT_FETCH_STOPPED = 5;
localparam integer CPN_STAT_FATAL = 6;  // ring state failed its check
localparam integer CPN_IRQ_DONE = 0;
localparam integer CPN_IRQ_ERROR = 1;
localparam [3:0] CPN_RETRY_LIMIT_RESET = 4'd3;
localparam integer CPN_RING_LOG_MAX = 16;
