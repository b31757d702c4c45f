/* Register addresses for the testbench */

#include "../../sw/kw_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Keep this numbering equal to kw_reg_e in kw_tb_pkg.sv */
enum kw_tb_reg {
  TB_ID = 0,
  TB_BUILD0,
  TB_BUILD1,
  TB_IRQ_STATUS,
  TB_IRQ_ENABLE,
  TB_FRAME_HDR,
  TB_FRAME_LEN,
  TB_TYPE_OFFSET,
  TB_FILTER_CFG,
  TB_FILTER_GROUP,
  TB_CTX_STATUS,
  TB_CTX_CRC_EXPECT,
  TB_CTX_ARM,
  TB_CTX_SWAP_SEQ,
  TB_CTX_CRC_SEEN,
  TB_COUNTER_LO,
  TB_COUNTER_HI,
  TB_CAM_KEY_LO,
  TB_CAM_KEY_HI,
  TB_CAM_CTRL,
  TB_ACT_BUY,
  TB_ACT_SELL,
  TB_SHADOW,
  TB_ID_VALUE,
  TB_COUNTER_COUNT,
  TB_IMG_WORDS,
  TB_LINE_CTRL,
  TB_SEQUENCE_FIELD,
  TB_IDLE_LIMIT,
  TB_RESYNC,
  TB_LINE_STATUS,
  TB_LONGEST_WAIT,
  TB_NEWEST
};

unsigned kw_reg_addr(unsigned reg_kind, unsigned index) {
  switch (reg_kind) {
    case TB_ID: return KW_ID;
    case TB_BUILD0: return KW_BUILD0;
    case TB_BUILD1: return KW_BUILD1;
    case TB_IRQ_STATUS: return KW_IRQ_STATUS;
    case TB_IRQ_ENABLE: return KW_IRQ_ENABLE;
    case TB_FRAME_HDR: return KW_FRAME_HDR;
    case TB_FRAME_LEN: return KW_FRAME_LEN;
    case TB_TYPE_OFFSET: return KW_TYPE_OFFSET;
    case TB_FILTER_CFG: return KW_FILTER_CFG(index);
    case TB_FILTER_GROUP: return KW_FILTER_GROUP(index);
    case TB_CTX_STATUS: return KW_CTX_STATUS;
    case TB_CTX_CRC_EXPECT: return KW_CTX_CRC_EXPECT;
    case TB_CTX_ARM: return KW_CTX_ARM;
    case TB_CTX_SWAP_SEQ: return KW_CTX_SWAP_SEQ;
    case TB_CTX_CRC_SEEN: return KW_CTX_CRC_SEEN;
    case TB_COUNTER_LO: return KW_COUNTER_LO(index);
    case TB_COUNTER_HI: return KW_COUNTER_HI(index);
    case TB_CAM_KEY_LO: return KW_INST_CAM_KEY_LO(index);
    case TB_CAM_KEY_HI: return KW_INST_CAM_KEY_HI(index);
    case TB_CAM_CTRL: return KW_INST_CAM_CTRL(index);
    case TB_ACT_BUY: return KW_INST_ACT_BUY(index);
    case TB_ACT_SELL: return KW_INST_ACT_SELL(index);
    case TB_SHADOW: return KW_SHADOW(index);
    case TB_ID_VALUE: return KW_ID_VALUE;
    case TB_COUNTER_COUNT: return KW_CNT_COUNT;
    case TB_IMG_WORDS: return KW_IMG_WORDS;
    case TB_LINE_CTRL: return KW_LINE_CTRL;
    case TB_SEQUENCE_FIELD: return KW_SEQUENCE_FIELD;
    case TB_IDLE_LIMIT: return KW_IDLE_LIMIT;
    case TB_RESYNC: return KW_RESYNC;
    case TB_LINE_STATUS: return KW_LINE_STATUS;
    case TB_LONGEST_WAIT: return KW_LONGEST_WAIT;
    case TB_NEWEST: return KW_NEWEST(index);
    default: return 0xFFFFFFFFu;
  }
}

#ifdef __cplusplus
}
#endif
