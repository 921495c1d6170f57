// Juneau-LPM shared widths, field positions and codes

// stream widths
localparam JL_REQ_W = 160;
localparam JL_RSP_W = 48;
localparam JL_CMD_W = 128;
localparam JL_STS_W = 32;

// common field widths
localparam JL_TAG_W = 16;
localparam JL_NH_W = 20;
localparam JL_LEN_W = 7;
localparam JL_SLEN_W = 5;
localparam JL_PFX_W = 64;
localparam JL_TOP_W = 16;
localparam JL_SLOT_W = 7;
localparam JL_SLOTS = 128;
localparam JL_CTAG_W = 16;

// candidate lengths above the index, 17 to 64
localparam JL_SHORT_MAX = 16;
localparam JL_NLONG = 48;
localparam JL_NLONG_V4 = 16;
localparam JL_LIDX_W = 6;

// lookup request
localparam JL_REQ_ADDR_LSB = 0;
localparam JL_REQ_ADDR_W = 128;
localparam JL_REQ_TAG_LSB = 128;
localparam JL_REQ_FAM_BIT = 144;

// lookup response
localparam JL_RSP_TAG_LSB = 0;
localparam JL_RSP_NH_LSB = 16;
localparam JL_RSP_LEN_LSB = 36;
localparam JL_RSP_MATCH_BIT = 43;
localparam JL_RSP_DEFAULT_BIT = 44;
localparam JL_RSP_ERROR_BIT = 45;
localparam JL_RSP_FAM_BIT = 46;

// result kinds between units
localparam JL_KIND_W = 2;
localparam [1:0] JL_KIND_DEFAULT = 2'd0;
localparam [1:0] JL_KIND_MATCH = 2'd1;
localparam [1:0] JL_KIND_ERROR = 2'd2;

// route command
localparam JL_CMD_OP_LSB = 0;
localparam JL_CMD_OP_W = 4;
localparam JL_CMD_FAM_BIT = 4;
localparam JL_CMD_LEN_LSB = 5;
localparam JL_CMD_TAG_LSB = 16;
localparam JL_CMD_NH_LSB = 32;
localparam JL_CMD_PFX_LSB = 64;
localparam JL_CMD_LOC_BANK_LSB = 64;
localparam JL_CMD_LOC_BUCKET_LSB = 67;
localparam JL_CMD_LOC_WAY_LSB = 81;

localparam [3:0] JL_OP_INSERT = 4'd1;
localparam [3:0] JL_OP_DELETE = 4'd2;
localparam [3:0] JL_OP_MODIFY = 4'd3;
localparam [3:0] JL_OP_CLEAR = 4'd4;

// command status
localparam JL_STS_TAG_LSB = 0;
localparam JL_STS_CODE_LSB = 16;
localparam JL_STS_CODE_W = 4;
localparam JL_STS_OP_LSB = 20;
localparam JL_STS_MOVES_LSB = 24;
localparam JL_STS_MOVES_W = 6;

localparam [3:0] JL_ST_OK = 4'd0;
localparam [3:0] JL_ST_EXISTS = 4'd1;
localparam [3:0] JL_ST_NOT_FOUND = 4'd2;
localparam [3:0] JL_ST_TABLE_FULL = 4'd3;
localparam [3:0] JL_ST_BAD_CMD = 4'd4;
localparam [3:0] JL_ST_MEM_ERROR = 4'd5;
localparam [3:0] JL_ST_ECC_ERROR = 4'd6;

// hash key: family, length, prefix bits from the top
localparam JL_KEY_W = 72;
localparam JL_KEY_FAM_BIT = 71;
localparam JL_KEY_LEN_LSB = 64;
localparam JL_HASH_W = 87;
localparam JL_SEED_W = JL_KEY_W * JL_HASH_W;

// hash output fields
localparam JL_H_BF_BANK_LSB = 0;
localparam JL_H_BF_WORD_LSB = 5;
localparam JL_H_BF_BIT_LSB = 17;
localparam JL_H_BF_W = 53;
localparam JL_H_HT_BANK_A_LSB = 53;
localparam JL_H_HT_BUCKET_A_LSB = 56;
localparam JL_H_HT_OFFSET_LSB = 70;
localparam JL_H_HT_BUCKET_B_LSB = 73;

// filter geometry
localparam JL_BF_BANKS = 32;
localparam JL_BF_BANK_W = 5;
localparam JL_BF_WORD_W = 64;
localparam JL_BF_BIT_W = 6;
localparam JL_BF_K = 6;
localparam JL_BF_WORD_AW_MAX = 12;

// Filter-bank bits (hash bits 4:0) of the seed rows. Only the family row and
// the rows of prefix bits 0 to 20 are programmed there, so that a key's bank
// follows its family, its top 21 prefix bits and its length. Length bits 0
// to 4 map to bank bits 0 to 4, and length bits 5 and 6 to 16 and 5, which
// keeps IPv6 lengths 32 and 64 apart.
localparam [JL_KEY_W-1:0] JL_SEED_BANK_FREE = {1'b1, 7'd0, 21'h1FFFFF, 43'd0};
localparam [JL_KEY_W*JL_BF_BANK_W-1:0] JL_SEED_BANK_FIXED = {
  5'd0, 5'd5, 5'd16, 5'd16, 5'd8, 5'd4, 5'd2, 5'd1, {64{5'd0}}
};

// filter stage: query stream, lanes, bank queues and reassembly ring
localparam JL_BF_LANES = 32;
localparam JL_BF_LANE_ROWS = 16;
localparam JL_BF_QDEPTH = 6;
// an engine write copy serves 2^JL_BF_WR_GROUP_AW banks; one a bank keeps the
// parity tree of each bank on the pins of its own RAM
localparam JL_BF_WR_GROUP_AW = 0;
localparam JL_BF_RA_AW = 6;
localparam JL_BF_RA_SLOTS = 16;
localparam JL_BF_RA_SLOT_W = 4;
localparam JL_BF_MAX_SPAN = 3;
localparam JL_BF_TAG_W = 10;
localparam JL_BF_POS_W = 10;
localparam JL_BF_QUERY_W = 63;
localparam JL_BF_QUERY_TAG_LSB = 53;

// filter credits held by jl_req: query credits for places in the lanes,
// entry credits for reassembly entries
localparam JL_BF_QCREDITS = JL_BF_LANES * JL_BF_LANE_ROWS;
localparam JL_BF_QCREDIT_MIN = 48;
localparam JL_BF_QRESERVE_V4 = 16;
localparam JL_BF_QRESERVE_V6 = 48;
localparam JL_BF_ECREDITS = 1 << JL_BF_RA_AW;
localparam JL_BF_ECREDIT_MIN = 3;
localparam JL_BF_ERESERVE_V4 = 1;
localparam JL_BF_ERESERVE_V6 = 3;

// hash table geometry
localparam JL_HT_BANKS = 8;
localparam JL_HT_BANK_W = 3;
localparam JL_HT_WAYS = 4;
localparam JL_HT_WAY_W = 2;
localparam JL_HT_BUCKET_AW_MAX = 14;
localparam JL_HT_DATA_W = 88;
localparam JL_HT_CHECK_W = 8;
localparam JL_HT_ENTRY_W = 96;

// hash table entry data
localparam JL_HE_VALID_BIT = 0;
localparam JL_HE_FAM_BIT = 1;
localparam JL_HE_MARK_LSB = 2;
localparam JL_HE_MARK_W = 65;
localparam JL_HE_NH_LSB = 67;
localparam JL_HE_SPARE_BIT = 87;

// index entry data
localparam JL_IE_VALID_BIT = 0;
localparam JL_IE_LEN_LSB = 1;
localparam JL_IE_NH_LSB = 6;
localparam JL_IE_MASK_LSB = 26;
localparam JL_IE_V4_DATA_W = 42;
localparam JL_IE_V4_CHECK_W = 7;
localparam JL_IE_V6_DATA_W = 74;
localparam JL_IE_V6_CHECK_W = 8;

// index engine operations
localparam JL_IOP_W = 3;
localparam [2:0] JL_IOP_INIT = 3'd0;
localparam [2:0] JL_IOP_SHORT_INS = 3'd1;
localparam [2:0] JL_IOP_SHORT_DEL = 3'd2;
localparam [2:0] JL_IOP_SHORT_MOD = 3'd3;
localparam [2:0] JL_IOP_MASK_SET = 3'd4;
localparam [2:0] JL_IOP_MASK_CLR = 3'd5;
localparam [2:0] JL_IOP_CHECK = 3'd6;
localparam [2:0] JL_IOP_WRITE = 3'd7;

// reports of uncorrectable index entries, and the wait before a failed repair is retried
localparam JL_BAD_DEPTH = 4;
localparam JL_FIX_RETRY_WAIT = 1024;

// index read latency, request to result
localparam JL_IDX_RD_LAT = 3;

// error log record
localparam JL_ER_SYN_LSB = 0;
localparam JL_ER_RAM_LSB = 16;
localparam JL_ER_KIND_LSB = 20;
localparam JL_ER_AGENT_LSB = 24;
localparam [3:0] JL_RAM_IDX_V4 = 4'd0;
localparam [3:0] JL_RAM_IDX_V6 = 4'd1;
localparam [3:0] JL_RAM_FILTER = 4'd2;
localparam [3:0] JL_RAM_HASH = 4'd3;
localparam [3:0] JL_RAM_CNTMEM = 4'd4;
localparam [3:0] JL_EK_CORRECTED = 4'd1;
localparam [3:0] JL_EK_UNCORRECTABLE = 4'd2;
localparam [3:0] JL_EK_PARITY = 4'd3;
localparam [3:0] JL_EK_AXI_READ = 4'd4;
localparam [3:0] JL_EK_AXI_WRITE = 4'd5;
localparam [3:0] JL_AGENT_LOOKUP = 4'd0;
localparam [3:0] JL_AGENT_ENGINE = 4'd1;

// counter memory
localparam JL_AXI_AW = 32;
localparam JL_AXI_DW = 256;
localparam JL_AXI_IDW = 4;
localparam JL_CNT_W = 4;
localparam JL_CNT_MAX = 15;
localparam JL_LCNT_W = 32;

// register file defaults
localparam [7:0] JL_DEF_WRITE_SHARE = 8'd16;
localparam [5:0] JL_DEF_KICK_LIMIT = 6'd3;
localparam JL_KICK_LIMIT_MAX = 3;
localparam JL_POOL_W = 11;
localparam [10:0] JL_DEF_PROBE_POOL = 11'd512;
localparam [7:0] JL_DEF_LKP_LIMIT = 8'd24;
localparam JL_HOLD_WAIT = 16;
