#ifndef TUL_REGS_H
#define TUL_REGS_H

/* BLOCK LAYOUT */
#define TUL_CLASS_BASE                           0x0100u
#define TUL_CLASS_STRIDE                         0x0040u
#define TUL_LIST_STRIDE                          8u
#define TUL_LIST_ENTRIES                         1024u
#define TUL_CLASS_REG(c, offset) (TUL_CLASS_BASE + TUL_CLASS_STRIDE * (c) + (offset))
#define TUL_LIST_REG(offset, i) ((offset) + TUL_LIST_STRIDE * (i))

/* GLOBAL REGISTERS */
#define TUL_ID_OFFSET                            0x0000u
#define TUL_ID_RESET                             0x54534E31u

#define TUL_CTRL_OFFSET                          0x0004u
#define TUL_CTRL_PREEMPT_EN_SHIFT                0u
#define TUL_CTRL_PREEMPT_EN_MASK                 0x00000001u
#define TUL_CTRL_RESET                           0x00000000u

#define TUL_STATUS_OFFSET                        0x0008u
#define TUL_STATUS_CONFIG_PENDING_SHIFT          0u
#define TUL_STATUS_CONFIG_PENDING_MASK           0x00000001u
#define TUL_STATUS_LIST_LOCKED_SHIFT             1u
#define TUL_STATUS_LIST_LOCKED_MASK              0x00000002u
#define TUL_STATUS_MAC_VERIFIED_SHIFT            2u
#define TUL_STATUS_MAC_VERIFIED_MASK             0x00000004u
#define TUL_STATUS_LINK_RATE_SHIFT               4u
#define TUL_STATUS_LINK_RATE_MASK                0x00000030u
#define TUL_STATUS_PREEMPT_ACTIVE_SHIFT          6u
#define TUL_STATUS_PREEMPT_ACTIVE_MASK           0x00000040u
#define TUL_STATUS_GATE_ENABLED_SHIFT            7u
#define TUL_STATUS_GATE_ENABLED_MASK             0x00000080u
#define TUL_STATUS_RESET                         0x00000000u

#define TUL_IRQ_STATUS_OFFSET                    0x000Cu
#define TUL_IRQ_STATUS_LIST_DONE_SHIFT           0u
#define TUL_IRQ_STATUS_LIST_DONE_MASK            0x00000001u
#define TUL_IRQ_STATUS_CONFIG_ERROR_SHIFT        1u
#define TUL_IRQ_STATUS_CONFIG_ERROR_MASK         0x00000002u
#define TUL_IRQ_STATUS_RESET                     0x00000000u

#define TUL_IRQ_ENABLE_OFFSET                    0x0010u
#define TUL_IRQ_ENABLE_LIST_DONE_SHIFT           0u
#define TUL_IRQ_ENABLE_LIST_DONE_MASK            0x00000001u
#define TUL_IRQ_ENABLE_CONFIG_ERROR_SHIFT        1u
#define TUL_IRQ_ENABLE_CONFIG_ERROR_MASK         0x00000002u
#define TUL_IRQ_ENABLE_RESET                     0x00000000u

#define TUL_ERROR_ADDR_OFFSET                    0x0014u
#define TUL_ERROR_ADDR_SHIFT                     0u
#define TUL_ERROR_ADDR_MASK                      0x0000FFFFu
#define TUL_ERROR_ADDR_RESET                     0x00000000u

#define TUL_MAX_FRAME_OFFSET                     0x0018u
#define TUL_MAX_FRAME_SHIFT                      0u
#define TUL_MAX_FRAME_MASK                       0x00000FFFu
#define TUL_MAX_FRAME_RESET                      0x000005F2u

#define TUL_ADD_FRAG_SIZE_OFFSET                 0x001Cu
#define TUL_ADD_FRAG_SIZE_SHIFT                  0u
#define TUL_ADD_FRAG_SIZE_MASK                   0x00000003u
#define TUL_ADD_FRAG_SIZE_RESET                  0x00000000u

#define TUL_CQF_PAIR_OFFSET                      0x0020u
#define TUL_CQF_PAIR_ENABLE_SHIFT                0u
#define TUL_CQF_PAIR_ENABLE_MASK                 0x00000001u
#define TUL_CQF_PAIR_ODD_SHIFT                   4u
#define TUL_CQF_PAIR_ODD_MASK                    0x00000070u
#define TUL_CQF_PAIR_EVEN_SHIFT                  8u
#define TUL_CQF_PAIR_EVEN_MASK                   0x00000700u
#define TUL_CQF_PAIR_RESET                       0x00000000u

#define TUL_FREE_CELLS_OFFSET                    0x0024u
#define TUL_FREE_CELLS_SHIFT                     0u
#define TUL_FREE_CELLS_MASK                      0x000003FFu
#define TUL_FREE_CELLS_RESET                     0x00000200u

#define TUL_HOLD_ADVANCE_OFFSET                  0x0028u
#define TUL_HOLD_ADVANCE_SHIFT                   0u
#define TUL_HOLD_ADVANCE_MASK                    0x0000FFFFu

#define TUL_RELEASE_ADVANCE_OFFSET               0x002Cu
#define TUL_RELEASE_ADVANCE_SHIFT                0u
#define TUL_RELEASE_ADVANCE_MASK                 0x0000FFFFu

#define TUL_ORPHAN_WORDS_OFFSET                  0x0030u
#define TUL_ORPHAN_WORDS_RESET                   0x00000000u

/* GATE LIST REGISTERS */
#define TUL_GATE_CTRL_OFFSET                     0x0040u
#define TUL_GATE_CTRL_GATE_ENABLED_SHIFT         0u
#define TUL_GATE_CTRL_GATE_ENABLED_MASK          0x00000001u
#define TUL_GATE_CTRL_CONFIG_CHANGE_SHIFT        1u
#define TUL_GATE_CTRL_CONFIG_CHANGE_MASK         0x00000002u
#define TUL_GATE_CTRL_RESET                      0x00000000u

#define TUL_ADMIN_GATE_STATES_OFFSET             0x0044u
#define TUL_ADMIN_GATE_STATES_SHIFT              0u
#define TUL_ADMIN_GATE_STATES_MASK               0x000000FFu
#define TUL_ADMIN_GATE_STATES_RESET              0x000000FFu

#define TUL_ADMIN_LIST_LEN_OFFSET                0x0048u
#define TUL_ADMIN_LIST_LEN_SHIFT                 0u
#define TUL_ADMIN_LIST_LEN_MASK                  0x000007FFu
#define TUL_ADMIN_LIST_LEN_RESET                 0x00000001u

#define TUL_ADMIN_CYCLE_TIME_OFFSET              0x004Cu
#define TUL_ADMIN_CYCLE_TIME_RESET               0x000F4240u

#define TUL_ADMIN_CYCLE_EXT_OFFSET               0x0050u
#define TUL_ADMIN_CYCLE_EXT_RESET                0x00000000u

#define TUL_ADMIN_BASE_NSEC_OFFSET               0x0054u
#define TUL_ADMIN_BASE_NSEC_SHIFT                0u
#define TUL_ADMIN_BASE_NSEC_MASK                 0x3FFFFFFFu
#define TUL_ADMIN_BASE_NSEC_RESET                0x00000000u

#define TUL_ADMIN_BASE_SEC_LO_OFFSET             0x0058u
#define TUL_ADMIN_BASE_SEC_LO_RESET              0x00000000u

#define TUL_ADMIN_BASE_SEC_HI_OFFSET             0x005Cu
#define TUL_ADMIN_BASE_SEC_HI_SHIFT              0u
#define TUL_ADMIN_BASE_SEC_HI_MASK               0x0000FFFFu
#define TUL_ADMIN_BASE_SEC_HI_RESET              0x00000000u

#define TUL_OPER_GATE_STATES_OFFSET              0x0060u
#define TUL_OPER_GATE_STATES_SHIFT               0u
#define TUL_OPER_GATE_STATES_MASK                0x000000FFu
#define TUL_OPER_GATE_STATES_RESET               0x000000FFu

#define TUL_OPER_LIST_LEN_OFFSET                 0x0064u
#define TUL_OPER_LIST_LEN_SHIFT                  0u
#define TUL_OPER_LIST_LEN_MASK                   0x000007FFu
#define TUL_OPER_LIST_LEN_RESET                  0x00000000u

#define TUL_OPER_CYCLE_TIME_OFFSET               0x0068u
#define TUL_OPER_CYCLE_TIME_RESET                0x00000000u

#define TUL_OPER_CYCLE_EXT_OFFSET                0x006Cu
#define TUL_OPER_CYCLE_EXT_RESET                 0x00000000u

#define TUL_OPER_BASE_NSEC_OFFSET                0x0070u
#define TUL_OPER_BASE_NSEC_SHIFT                 0u
#define TUL_OPER_BASE_NSEC_MASK                  0x3FFFFFFFu
#define TUL_OPER_BASE_NSEC_RESET                 0x00000000u

#define TUL_OPER_BASE_SEC_LO_OFFSET              0x0074u
#define TUL_OPER_BASE_SEC_LO_RESET               0x00000000u

#define TUL_OPER_BASE_SEC_HI_OFFSET              0x0078u
#define TUL_OPER_BASE_SEC_HI_SHIFT               0u
#define TUL_OPER_BASE_SEC_HI_MASK                0x0000FFFFu
#define TUL_OPER_BASE_SEC_HI_RESET               0x00000000u

#define TUL_CHANGE_TIME_LO_OFFSET                0x007Cu
#define TUL_CHANGE_TIME_LO_SHIFT                 0u
#define TUL_CHANGE_TIME_LO_MASK                  0xFFFFFFFFu
#define TUL_CHANGE_TIME_LO_RESET                 0x00000000u

#define TUL_CHANGE_TIME_HI_OFFSET                0x0080u
#define TUL_CHANGE_TIME_HI_RESET                 0x00000000u

#define TUL_CHANGE_ERRORS_OFFSET                 0x0084u
#define TUL_CHANGE_ERRORS_SHIFT                  0u
#define TUL_CHANGE_ERRORS_MASK                   0x0000FFFFu
#define TUL_CHANGE_ERRORS_RESET                  0x00000000u

/* PER-CLASS REGISTERS, OFFSETS FROM THE CLASS BLOCK */
#define TUL_CLASS_MODE_OFFSET                    0x0000u
#define TUL_CLASS_MODE_MODE_SHIFT                0u
#define TUL_CLASS_MODE_MODE_MASK                 0x00000007u
#define TUL_CLASS_MODE_PREEMPTABLE_SHIFT         4u
#define TUL_CLASS_MODE_PREEMPTABLE_MASK          0x00000010u
#define TUL_CLASS_MODE_RESET                     0x00000000u

#define TUL_IDLE_SLOPE_OFFSET                    0x0004u
#define TUL_IDLE_SLOPE_SHIFT                     0u
#define TUL_IDLE_SLOPE_MASK                      0x000FFFFFu
#define TUL_IDLE_SLOPE_RESET                     0x00000000u

#define TUL_CELL_LIMITS_OFFSET                   0x0008u
#define TUL_CELL_LIMITS_RESERVED_SHIFT           0u
#define TUL_CELL_LIMITS_RESERVED_MASK            0x000003FFu
#define TUL_CELL_LIMITS_MAX_SHIFT                16u
#define TUL_CELL_LIMITS_MAX_MASK                 0x03FF0000u
#define TUL_CELL_LIMITS_RESET                    0x02000000u

#define TUL_CELLS_HELD_OFFSET                    0x000Cu
#define TUL_CELLS_HELD_SHIFT                     0u
#define TUL_CELLS_HELD_MASK                      0x000003FFu
#define TUL_CELLS_HELD_RESET                     0x00000000u

#define TUL_CREDIT_LO_OFFSET                     0x0010u
#define TUL_CREDIT_LO_RESET                      0x00000000u

#define TUL_CREDIT_HI_OFFSET                     0x0014u
#define TUL_CREDIT_HI_RESET                      0x00000000u

#define TUL_TX_FRAMES_OFFSET                     0x0018u
#define TUL_TX_FRAMES_RESET                      0x00000000u

#define TUL_DROP_SHORT_OFFSET                    0x001Cu
#define TUL_DROP_SHORT_RESET                     0x00000000u

#define TUL_DROP_LONG_OFFSET                     0x0020u
#define TUL_DROP_LONG_RESET                      0x00000000u

#define TUL_DROP_KEEP_OFFSET                     0x0024u
#define TUL_DROP_KEEP_RESET                      0x00000000u

#define TUL_DROP_NOCELL_OFFSET                   0x0028u
#define TUL_DROP_NOCELL_RESET                    0x00000000u

#define TUL_DROP_ABORTED_OFFSET                  0x002Cu
#define TUL_DROP_ABORTED_RESET                   0x00000000u

#define TUL_CQF_OVERRUN_OFFSET                   0x0030u
#define TUL_CQF_OVERRUN_RESET                    0x00000000u

#define TUL_DROP_NOWINDOW_OFFSET                 0x0034u
#define TUL_DROP_NOWINDOW_RESET                  0x00000000u

#define TUL_DROP_REMAINDER_OFFSET                0x0038u
#define TUL_DROP_REMAINDER_RESET                 0x00000000u

/* GATE LIST WINDOWS, ENTRY 0 */
#define TUL_ADMIN_ENTRY_CTRL_OFFSET              0x4000u
#define TUL_ADMIN_ENTRY_CTRL_GATE_STATES_SHIFT   0u
#define TUL_ADMIN_ENTRY_CTRL_GATE_STATES_MASK    0x000000FFu
#define TUL_ADMIN_ENTRY_CTRL_OPERATION_SHIFT     8u
#define TUL_ADMIN_ENTRY_CTRL_OPERATION_MASK      0x00000300u

#define TUL_ADMIN_ENTRY_INTERVAL_OFFSET          0x4004u

#define TUL_OPER_ENTRY_CTRL_OFFSET               0x6000u

#define TUL_OPER_ENTRY_INTERVAL_OFFSET           0x6004u

#endif
