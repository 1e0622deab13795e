// CABAC coder types
package pv_cabac_pkg;
  import pv_pkg::*;
  import pv_cabac_tables_pkg::*;

  // Operations from the binarizer to the arithmetic engine
  typedef enum logic [2:0] {
    OP_REGULAR     = 3'd0,
    OP_BYPASS      = 3'd1,
    OP_TERMINATE   = 3'd2,
    OP_TOKEN       = 3'd3,
    OP_ALIGN       = 3'd4,
    OP_CTX_INIT    = 3'd5,
    OP_ENGINE_INIT = 3'd6
  } cabac_op_e;

  typedef struct packed {
    logic                  valid;
    cabac_op_e             kind;
    logic [CTX_ADDR_W-1:0] ctx;
    logic                  bin;
    pv_token_t             token;
  } cabac_op_t;

  // Context state, pStateIdx and valMPS
  typedef struct packed {
    logic [5:0] state;
    logic       mps;
  } cabac_ctx_t;

  // Records from the engine to the bit writer
  typedef enum logic [1:0] {
    REC_BITS  = 2'd0,
    REC_TOKEN = 2'd1,
    REC_ALIGN = 2'd2
  } cabac_rec_e;

  localparam int unsigned RUN_W = 32;
  localparam int unsigned LIT_W = 11;
  localparam int unsigned LIT_LEN_W = 4;

  // Resolved bits: an optional lead bit, run_len copies of its inverse, then lit_len literal bits
  typedef struct packed {
    cabac_rec_e           kind;
    logic                 lead;
    logic                 lead_bit;
    logic [RUN_W-1:0]     run_len;
    logic [LIT_W-1:0]     lit;
    logic [LIT_LEN_W-1:0] lit_len;
    pv_token_t            token;
  } cabac_rec_t;

  // Value fields of a TOK_CABAC_INIT token
  localparam int unsigned INIT_QP_LSB = 0;
  localparam int unsigned INIT_IDC_LSB = 6;
  localparam int unsigned INIT_I_SLICE = 8;
  localparam int unsigned INIT_ENGINE_ONLY = 9;

  // Value fields of a TOK_CABAC_BLOCK token
  localparam int unsigned BLOCK_CBF = 3;
  localparam int unsigned BLOCK_INC_LSB = 4;
  localparam int unsigned BLOCK_CBF_CODED = 6;

  // Value fields of a TOK_CABAC_COEF token and the last flag in aux
  localparam int unsigned COEF_POS_LSB = 16;
  localparam int unsigned COEF_LAST = 0;

  // Context increment field of a TOK_CABAC_SE token
  localparam int unsigned SE_INC_LSB = 16;

  // Bin excess 3B - 288M that the coder writes into the TOK_NAL_END of a picture end
  localparam int unsigned EXCESS_LSB = 3;
  localparam int unsigned EXCESS_W = 29;

endpackage
