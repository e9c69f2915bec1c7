/* Nanded-NVMe register map for software: BAR0 and the firmware port */

#ifndef ND_REGS_H
#define ND_REGS_H

#include <stdint.h>

/* BAR0 controller registers */
#define ND_BAR_CAP_LO 0x0000u
#define ND_BAR_CAP_HI 0x0004u
#define ND_BAR_VS 0x0008u
#define ND_BAR_INTMS 0x000Cu
#define ND_BAR_INTMC 0x0010u
#define ND_BAR_CC 0x0014u
#define ND_BAR_CSTS 0x001Cu
#define ND_BAR_AQA 0x0024u
#define ND_BAR_ASQ_LO 0x0028u
#define ND_BAR_ASQ_HI 0x002Cu
#define ND_BAR_ACQ_LO 0x0030u
#define ND_BAR_ACQ_HI 0x0034u

/* BAR0 windows */
#define ND_BAR_DB_BASE 0x1000u
#define ND_BAR_MSIX_BASE 0x2000u
#define ND_BAR_PBA_BASE 0x3000u
#define ND_BAR_SQ_TDBL(y) (ND_BAR_DB_BASE + 8u * (uint32_t)(y))
#define ND_BAR_CQ_HDBL(y) (ND_BAR_DB_BASE + 8u * (uint32_t)(y) + 4u)

/* MSI-X table entry */
#define ND_MSIX_ENTRY(v) (ND_BAR_MSIX_BASE + 16u * (uint32_t)(v))
#define ND_MSIX_ADDR_LO 0x0u
#define ND_MSIX_ADDR_HI 0x4u
#define ND_MSIX_DATA 0x8u
#define ND_MSIX_CTRL 0xCu
#define ND_MSIX_CTRL_MASK (1u << 0)
#define ND_PBA_DWORD(v) (ND_BAR_PBA_BASE + 4u * ((uint32_t)(v) >> 5))

/* CAP */
#define ND_CAP_VALUE 0x000000201403FFFFull
#define ND_CAP_MQES(cap) ((uint32_t)((cap) & 0xFFFFu))
#define ND_CAP_CQR (1ull << 16)
#define ND_CAP_AMS_SHIFT 17
#define ND_CAP_AMS_MASK (0x3ull << ND_CAP_AMS_SHIFT)
#define ND_CAP_TO_SHIFT 24
#define ND_CAP_TO_MASK (0xFFull << ND_CAP_TO_SHIFT)
#define ND_CAP_DSTRD_SHIFT 32
#define ND_CAP_DSTRD_MASK (0xFull << ND_CAP_DSTRD_SHIFT)
#define ND_CAP_NSSRS (1ull << 36)
#define ND_CAP_CSS_SHIFT 37
#define ND_CAP_CSS_MASK (0xFFull << ND_CAP_CSS_SHIFT)
#define ND_CAP_MPSMIN_SHIFT 48
#define ND_CAP_MPSMIN_MASK (0xFull << ND_CAP_MPSMIN_SHIFT)
#define ND_CAP_MPSMAX_SHIFT 52
#define ND_CAP_MPSMAX_MASK (0xFull << ND_CAP_MPSMAX_SHIFT)

/* CAP of a VF: no weighted round robin */
#define ND_CAP_VF_VALUE 0x000000201401FFFFull

/* VS */
#define ND_VS_VALUE 0x00010400u

/* CC */
#define ND_CC_EN (1u << 0)
#define ND_CC_CSS_SHIFT 4
#define ND_CC_CSS_MASK (0x7u << ND_CC_CSS_SHIFT)
#define ND_CC_MPS_SHIFT 7
#define ND_CC_MPS_MASK (0xFu << ND_CC_MPS_SHIFT)
#define ND_CC_AMS_SHIFT 11
#define ND_CC_AMS_MASK (0x7u << ND_CC_AMS_SHIFT)
#define ND_CC_AMS_RR 0u
#define ND_CC_AMS_WRR 1u
#define ND_CC_SHN_SHIFT 14
#define ND_CC_SHN_MASK (0x3u << ND_CC_SHN_SHIFT)
#define ND_CC_SHN_NORMAL 1u
#define ND_CC_SHN_ABRUPT 2u
#define ND_CC_IOSQES_SHIFT 16
#define ND_CC_IOSQES_MASK (0xFu << ND_CC_IOSQES_SHIFT)
#define ND_CC_IOCQES_SHIFT 20
#define ND_CC_IOCQES_MASK (0xFu << ND_CC_IOCQES_SHIFT)
#define ND_CC_WR_MASK 0x00FFFFF1u

/* CSTS */
#define ND_CSTS_RDY (1u << 0)
#define ND_CSTS_CFS (1u << 1)
#define ND_CSTS_SHST_SHIFT 2
#define ND_CSTS_SHST_MASK (0x3u << ND_CSTS_SHST_SHIFT)
#define ND_SHST_NORMAL 0u
#define ND_SHST_BUSY 1u
#define ND_SHST_DONE 2u

/* AQA */
#define ND_AQA_ASQS_SHIFT 0
#define ND_AQA_ASQS_MASK (0xFFFu << ND_AQA_ASQS_SHIFT)
#define ND_AQA_ACQS_SHIFT 16
#define ND_AQA_ACQS_MASK (0xFFFu << ND_AQA_ACQS_SHIFT)

/* firmware port: interrupt, control and status */
#define ND_FW_IRQ_STATUS 0x0000u
#define ND_FW_IRQ_ENABLE 0x0004u
#define ND_FW_CTL_STATUS 0x0008u
#define ND_FW_SHN_ACK 0x000Cu
#define ND_FW_IRQ_MB (1u << 0)
#define ND_FW_IRQ_EV (1u << 1)
#define ND_FW_IRQ_XFER (1u << 2)
#define ND_FW_IRQ_QDEL (1u << 3)
#define ND_FW_IRQ_SHN (1u << 4)
#define ND_FW_IRQ_RST (1u << 5)
#define ND_FW_IRQ_FUNC (1u << 6)
#define ND_FW_IRQ_BARRIER (1u << 7)
#define ND_FW_IRQ_FRST (1u << 8)
#define ND_FW_CTL_RDY (1u << 0)
#define ND_FW_CTL_CFS (1u << 1)
#define ND_FW_CTL_SHST_SHIFT 2
#define ND_FW_CTL_SHST_MASK (0x3u << ND_FW_CTL_SHST_SHIFT)
#define ND_FW_CTL_RIP (1u << 4)
#define ND_FW_CTL_EN (1u << 8)
#define ND_FW_CTL_SHN_SHIFT 9
#define ND_FW_CTL_SHN_MASK (0x3u << ND_FW_CTL_SHN_SHIFT)

/* mailbox */
#define ND_FW_MB_STATUS 0x0100u
#define ND_FW_MB_ENTRY 0x0104u
#define ND_FW_MB_POP 0x0108u
#define ND_FW_MB_SQE(n) (0x0140u + 4u * (uint32_t)(n))
#define ND_FW_MB_DEPTH 32u
#define ND_FW_MB_COUNT(s) ((s) & 0x3Fu)
#define ND_FW_MB_TAG(e) ((e) & 0x3FFu)
#define ND_FW_MB_SQID(e) (((e) >> 16) & 0xFFu)
#define ND_FW_MB_FUNC(e) (((e) >> 10) & 0x3Fu)
#define ND_FW_MB_LOCAL_SQID(e) (((e) >> 24) & 0xFFu)

/* completion post */
#define ND_FW_POST_TAG 0x0200u
#define ND_FW_POST_DW0 0x0204u
#define ND_FW_POST_DW1 0x0208u
#define ND_FW_POST_STATUS 0x020Cu

/* firmware transfers */
#define ND_FW_XFER_TAG 0x0300u
#define ND_FW_XFER_CTRL 0x0304u
#define ND_FW_XFER_LEN 0x0308u
#define ND_FW_XFER_OFF 0x030Cu
#define ND_FW_XFER_DPTR(n) (0x0310u + 4u * (uint32_t)(n))
#define ND_FW_XFER_START 0x0320u
#define ND_FW_XFER_STATUS 0x0324u
#define ND_FW_XFER_LAST 0x0328u
#define ND_FW_XFER_CTRL_D2H (1u << 0)
#define ND_FW_XFER_CTRL_PSDT_SHIFT 4
#define ND_FW_XFER_CTRL_PSDT_MASK (0x3u << ND_FW_XFER_CTRL_PSDT_SHIFT)
#define ND_FW_XFER_MAX 4096u
#define ND_FW_XFER_DONE(s) ((s) & 0xFFFFu)
#define ND_FW_XFER_SC(s) (((s) >> 16) & 0xFFu)
#define ND_FW_XFER_ERR (1u << 24)
#define ND_FW_XFER_BUSY (1u << 31)
#define ND_FW_XFER_LAST_TAG(l) ((l) & 0x3FFu)
#define ND_FW_XFER_LAST_ERR (1u << 16)
#define ND_FW_XFER_LAST_D2H (1u << 17)

/* event queue */
#define ND_FW_EV_STATUS 0x0400u
#define ND_FW_EV_LO 0x0404u
#define ND_FW_EV_HI 0x0408u
#define ND_FW_EV_POP 0x040Cu
#define ND_FW_EV_DEPTH 32u
#define ND_FW_EV_COUNT(s) ((s) & 0x3Fu)
#define ND_FW_EV_OVF (1u << 31)
#define ND_EV_CODE(hi) (((hi) >> 24) & 0xFFu)
#define ND_EV_NONE 0x00u
#define ND_EV_DB_REG 0x01u
#define ND_EV_DB_VALUE 0x02u
#define ND_EV_SQ_FETCH_ERR 0x03u
#define ND_EV_CMD_ERR 0x04u
#define ND_EV_CQE_WR_ERR 0x05u
#define ND_EV_MSIX_WR_ERR 0x06u
#define ND_EV_FUNC(lo) (((lo) >> 10) & 0x3Fu)

/* queue create */
#define ND_FW_QC_QID 0x0500u
#define ND_FW_QC_BASE_LO 0x0504u
#define ND_FW_QC_BASE_HI 0x0508u
#define ND_FW_QC_SIZE 0x050Cu
#define ND_FW_QC_SQ_ATTR 0x0510u
#define ND_FW_QC_CQ_ATTR 0x0514u
#define ND_FW_QC_CREATE 0x0518u
#define ND_FW_QC_SQ_ATTR_VAL(cqid, qprio) \
  (((uint32_t)(cqid) & 0xFFu) | (((uint32_t)(qprio) & 0x3u) << 16))
#define ND_FW_QC_CQ_ATTR_VAL(vec, ien) \
  (((uint32_t)(vec) & 0xFFu) | ((ien) ? (1u << 16) : 0u))
#define ND_FW_QC_OWNER 0x051Cu
#define ND_FW_QC_OWNER_VAL(func, local_qid) \
  (((uint32_t)(func) & 0x3Fu) | (((uint32_t)(local_qid) & 0xFFu) << 8))
#define ND_FW_QC_CREATE_SQ 0u
#define ND_FW_QC_CREATE_CQ 1u

/* queue delete */
#define ND_FW_QDEL_REQ 0x0580u
#define ND_FW_QDEL_STATUS 0x0584u
#define ND_FW_QDEL_REQ_VAL(qid, cq) \
  (((uint32_t)(qid) & 0xFFu) | ((cq) ? (1u << 16) : 0u))
#define ND_FW_QDEL_DONE (1u << 0)
#define ND_FW_QDEL_BUSY (1u << 1)
#define ND_FW_QDEL_DONE_QID(s) (((s) >> 8) & 0xFFu)
#define ND_FW_QDEL_DONE_CQ (1u << 16)

/* abort */
#define ND_FW_ABORT_CID 0x0600u
#define ND_FW_ABORT_REQ 0x0604u
#define ND_FW_ABORT_STATUS 0x0608u
#define ND_FW_ABORT_REQ_VAL(sqid, by_cid) \
  (((uint32_t)(sqid) & 0xFFu) | ((by_cid) ? (1u << 16) : 0u))
#define ND_FW_ABORT_BUSY (1u << 0)

/* configuration */
#define ND_FW_NS_ACTIVE 0x0700u
#define ND_FW_ARB 0x0704u
#define ND_FW_COAL_CFG 0x0708u
#define ND_FW_COAL_VEC 0x070Cu
#define ND_FW_ARB_WR_MASK 0xFFFFFF07u
#define ND_FW_ARB_VAL(ab, lpw, mpw, hpw)                                     \
  (((uint32_t)(ab) & 0x7u) | (((uint32_t)(lpw) & 0xFFu) << 8) |             \
   (((uint32_t)(mpw) & 0xFFu) << 16) | (((uint32_t)(hpw) & 0xFFu) << 24))
#define ND_FW_COAL_CFG_VAL(thr, time) \
  (((uint32_t)(thr) & 0xFFu) | (((uint32_t)(time) & 0xFFu) << 8))
#define ND_FW_COAL_VEC_VAL(vec, cd) \
  (((uint32_t)(vec) & 0xFFu) | ((cd) ? (1u << 16) : 0u))

/* function table */
#define ND_NUM_VF_MAX 63u
#define ND_FUNC_PF 0u
#define ND_FW_FUNC_SEL 0x0800u
#define ND_FW_FUNC_QUEUES 0x0804u
#define ND_FW_FUNC_VECTORS 0x0808u
#define ND_FW_FUNC_TAG_QUOTA 0x080Cu
#define ND_FW_FUNC_NS_ATTACH 0x0810u
#define ND_FW_FUNC_ONLINE 0x0814u
#define ND_FW_FUNC_CTL_STATUS 0x0818u
#define ND_FW_FUNC_REJECT 0x081Cu
#define ND_FW_FUNC_BARRIER_LO 0x0820u
#define ND_FW_FUNC_BARRIER_HI 0x0824u
#define ND_FW_FUNC_RESET 0x0828u
#define ND_FW_FUNC_RST_LO 0x082Cu
#define ND_FW_FUNC_RST_HI 0x0830u
#define ND_FW_FUNC_RANGE_VAL(base, count) \
  (((uint32_t)(base) & 0xFFu) | (((uint32_t)(count) & 0xFFu) << 8))
#define ND_FW_FUNC_BASE(r) ((r) & 0xFFu)
#define ND_FW_FUNC_COUNT(r) (((r) >> 8) & 0xFFu)
#define ND_FW_FUNC_TAG_QUOTA_MASK 0x7FFu
#define ND_FW_FUNC_ONLINE_BIT (1u << 0)
#define ND_FW_FUNC_REJ (1u << 0)
#define ND_FW_FUNC_REJ_FUNC(r) (((r) >> 8) & 0x3Fu)
#define ND_FW_FUNC_REJ_REG(r) (((r) >> 16) & 0xFFu)
#define ND_FW_FUNC_RESET_VAL(f) ((uint32_t)(f) & 0x3Fu)

/* data buffer */
#define ND_FW_BUF_BASE 0x8000u
#define ND_FW_BUF_BYTES 4096u

#endif
