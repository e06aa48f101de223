#ifndef PV_REGS_H
#define PV_REGS_H

#include <stdint.h>

/* OFFSETS */
#define PV_REG_ID          0x000u
#define PV_REG_CTRL        0x004u
#define PV_REG_STATUS      0x008u
#define PV_REG_IRQ_STAT    0x00Cu
#define PV_REG_IRQ_EN      0x010u
#define PV_REG_TIM0        0x020u
#define PV_REG_TIM1        0x024u
#define PV_REG_TIM2        0x028u
#define PV_REG_TIM3        0x02Cu
#define PV_REG_TIM4        0x030u
#define PV_REG_TIM5        0x034u
#define PV_REG_TIM6        0x038u
#define PV_REG_TIM7        0x03Cu
#define PV_REG_PWR         0x040u
#define PV_REG_MR          0x044u
#define PV_REG_QOS         0x048u
#define PV_REG_SCHED       0x04Cu
#define PV_REG_CE_ADDR     0x060u
#define PV_REG_CE_INFO     0x064u
#define PV_REG_UE_ADDR     0x068u
#define PV_REG_UE_INFO     0x06Cu
#define PV_REG_CE_CNT      0x070u
#define PV_REG_UE_CNT      0x074u
#define PV_REG_PHY_CNT     0x078u
#define PV_REG_DROP_CNT    0x07Cu
#define PV_REG_ACT_CNT(n)  (0x080u + 4u * ((n) - 1u))  /* n = sectors opened, 1 to 8 */
#define PV_REG_RD_BEATS    0x0A0u
#define PV_REG_WR_BEATS    0x0A4u

/* RESET VALUES */
#define PV_ID_VALUE        0x50560100u
#define PV_CTRL_RESET      0x000000F0u
#define PV_TIM0_RESET      0x4A341616u
#define PV_TIM1_RESET      0x0C220804u
#define PV_TIM2_RESET      0x04080418u
#define PV_TIM3_RESET      0x0802040Cu
#define PV_TIM4_RESET      0x10161016u
#define PV_TIM5_RESET      0x02400230u
#define PV_TIM6_RESET      0x00801860u
#define PV_TIM7_RESET      0x080A0240u
#define PV_PWR_RESET       0x00000040u
#define PV_MR_RESET        0x00000000u
#define PV_QOS_RESET       0x00000000u
#define PV_SCHED_RESET     0x01000820u

/* CTRL */
#define PV_CTRL_INIT       (1u << 0)
#define PV_CTRL_UPDATE     (1u << 1)
#define PV_CTRL_FULLROW    (1u << 2)
#define PV_CTRL_PD_EN      (1u << 3)
#define PV_CTRL_PRED_EN    (1u << 4)
#define PV_CTRL_COAL_EN    (1u << 5)
#define PV_CTRL_SCRUB_EN   (1u << 6)
#define PV_CTRL_REF_EN     (1u << 7)

/* STATUS */
#define PV_STATUS_INIT_DONE  (1u << 0)
#define PV_STATUS_UPD_BUSY   (1u << 1)
#define PV_STATUS_SR         (1u << 2)
#define PV_STATUS_PD_SHIFT   4
#define PV_STATUS_PD_MASK    (0xFu << PV_STATUS_PD_SHIFT)

/* IRQ_STAT AND IRQ_EN */
#define PV_IRQ_CE          (1u << 0)
#define PV_IRQ_UE          (1u << 1)
#define PV_IRQ_PHY         (1u << 2)
#define PV_IRQ_DROP        (1u << 3)

/* FIELDS */
#define PV_FIELD(reg, name)     (((reg) & name##_MASK) >> name##_SHIFT)
#define PV_FIELD_SET(name, v)   (((uint32_t)(v) << name##_SHIFT) & name##_MASK)

#define PV_TIM0_TRCD_SHIFT    0
#define PV_TIM0_TRCD_MASK     (0xFFu << 0)
#define PV_TIM0_TRP_SHIFT     8
#define PV_TIM0_TRP_MASK      (0xFFu << 8)
#define PV_TIM0_TRAS_SHIFT    16
#define PV_TIM0_TRAS_MASK     (0xFFu << 16)
#define PV_TIM0_TRC_SHIFT     24
#define PV_TIM0_TRC_MASK      (0xFFu << 24)

#define PV_TIM1_TRRD_S_SHIFT  0
#define PV_TIM1_TRRD_S_MASK   (0xFFu << 0)
#define PV_TIM1_TRRD_L_SHIFT  8
#define PV_TIM1_TRRD_L_MASK   (0xFFu << 8)
#define PV_TIM1_TFAW_SHIFT    16
#define PV_TIM1_TFAW_MASK     (0xFFu << 16)
#define PV_TIM1_TRTP_SHIFT    24
#define PV_TIM1_TRTP_MASK     (0xFFu << 24)

#define PV_TIM2_TWR_SHIFT     0
#define PV_TIM2_TWR_MASK      (0xFFu << 0)
#define PV_TIM2_TCCD_S_SHIFT  8
#define PV_TIM2_TCCD_S_MASK   (0xFFu << 8)
#define PV_TIM2_TCCD_L_SHIFT  16
#define PV_TIM2_TCCD_L_MASK   (0xFFu << 16)
#define PV_TIM2_TWTR_S_SHIFT  24
#define PV_TIM2_TWTR_S_MASK   (0xFFu << 24)

#define PV_TIM3_TWTR_L_SHIFT  0
#define PV_TIM3_TWTR_L_MASK   (0xFFu << 0)
#define PV_TIM3_TRTW_SHIFT    8
#define PV_TIM3_TRTW_MASK     (0xFFu << 8)
#define PV_TIM3_TRTRS_SHIFT   16
#define PV_TIM3_TRTRS_MASK    (0xFFu << 16)
#define PV_TIM3_TMRD_SHIFT    24
#define PV_TIM3_TMRD_MASK     (0xFFu << 24)

#define PV_TIM4_CL_SHIFT      0
#define PV_TIM4_CL_MASK       (0xFFu << 0)
#define PV_TIM4_CWL_SHIFT     8
#define PV_TIM4_CWL_MASK      (0xFFu << 8)
#define PV_TIM4_RDLAT_SHIFT   16
#define PV_TIM4_RDLAT_MASK    (0xFFu << 16)
#define PV_TIM4_WRLAT_SHIFT   24
#define PV_TIM4_WRLAT_MASK    (0xFFu << 24)

#define PV_TIM5_TRFC_SHIFT    0
#define PV_TIM5_TRFC_MASK     (0xFFFu << 0)
#define PV_TIM5_TXS_SHIFT     16
#define PV_TIM5_TXS_MASK      (0xFFFu << 16)

#define PV_TIM6_TREFI_SHIFT   0
#define PV_TIM6_TREFI_MASK    (0xFFFFu << 0)
#define PV_TIM6_TZQ_SHIFT     16
#define PV_TIM6_TZQ_MASK      (0xFFFu << 16)

#define PV_TIM7_TXPR_SHIFT    0
#define PV_TIM7_TXPR_MASK     (0xFFFu << 0)
#define PV_TIM7_TXP_SHIFT     16
#define PV_TIM7_TXP_MASK      (0xFFu << 16)
#define PV_TIM7_TCKE_SHIFT    24
#define PV_TIM7_TCKE_MASK     (0xFFu << 24)

#define PV_PWR_PD_IDLE_SHIFT  0
#define PV_PWR_PD_IDLE_MASK   (0xFFFFu << 0)

#define PV_MR_MR2_SHIFT       0
#define PV_MR_MR2_MASK        (0xFFFFu << 0)
#define PV_MR_MR3_SHIFT       16
#define PV_MR_MR3_MASK        (0xFFFFu << 16)

#define PV_QOS_PRIO_SHIFT(p)  (4 * (p))
#define PV_QOS_PRIO_MASK(p)   (0xFu << (4 * (p)))
#define PV_QOS_CLASS_THR_SHIFT  16
#define PV_QOS_CLASS_THR_MASK   (0xFu << 16)

#define PV_SCHED_WM_HIGH_SHIFT  0
#define PV_SCHED_WM_HIGH_MASK   (0x3Fu << 0)
#define PV_SCHED_WM_LOW_SHIFT   8
#define PV_SCHED_WM_LOW_MASK    (0x3Fu << 8)
#define PV_SCHED_AGE_CAP_SHIFT  16
#define PV_SCHED_AGE_CAP_MASK   (0x3FFu << 16)

#define PV_ERR_ADDR_LINE_SHIFT  0
#define PV_ERR_ADDR_LINE_MASK   0x1FFFFFFFu
#define PV_ERR_INFO_SYND_SHIFT   0
#define PV_ERR_INFO_SYND_MASK    (0xFFu << 0)
#define PV_ERR_INFO_WORD_SHIFT   8
#define PV_ERR_INFO_WORD_MASK    (0x7u << 8)
#define PV_ERR_INFO_POISON       (1u << 11)  /* UE_INFO only */

#endif
