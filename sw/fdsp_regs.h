/* Francolin-DSP control registers */

#ifndef FDSP_REGS_H
#define FDSP_REGS_H

/* Control register numbers for MVC */
#define FDSP_CR_CSR 0u
#define FDSP_CR_IER 1u
#define FDSP_CR_IFR 2u
#define FDSP_CR_ISR 3u
#define FDSP_CR_ICR 4u
#define FDSP_CR_VTB 5u
#define FDSP_CR_IRP 6u
#define FDSP_CR_NRP 7u
#define FDSP_CR_EFR 8u
#define FDSP_CR_LMR 9u
#define FDSP_CR_AMR 10u
#define FDSP_CR_FPCR 11u
#define FDSP_CR_IRQS 16u
#define FDSP_CR_IRQT(k) (17u + (k))
#define FDSP_CR_NRQS 24u
#define FDSP_CR_NRQT(k) (25u + (k))

/* CSR */
#define FDSP_CSR_GIE (1u << 0)
#define FDSP_CSR_PGIE (1u << 1)
#define FDSP_CSR_NMIE (1u << 2)

/* IER, IFR, ISR, ICR */
#define FDSP_INT_NMI (1u << 1)
#define FDSP_INT(n) (1u << (n))
#define FDSP_INT_MASK 0x0000fff0u

/* VTB */
#define FDSP_VTB_MASK 0xfffffe00u

/* EFR */
#define FDSP_EFR_UNDEF (1u << 0)
#define FDSP_EFR_UNIT (1u << 1)
#define FDSP_EFR_XPATH (1u << 2)
#define FDSP_EFR_COLL (1u << 3)
#define FDSP_EFR_RET (1u << 4)
#define FDSP_EFR_NEST (1u << 30)
#define FDSP_EFR_IERR (1u << 31)

/* LMR */
#define FDSP_LMR_SAT (1u << 0)
#define FDSP_LMR_SATF (1u << 1)

/* AMR: mode of An and Bn for n from 4 to 7 */
#define FDSP_AMR_LINEAR 0u
#define FDSP_AMR_CIRC_BK0 1u
#define FDSP_AMR_CIRC_BK1 2u
#define FDSP_AMR_MODE_MASK 0x3u
#define FDSP_AMR_MODE_SHIFT_A(n) (2u * ((n) - 4u))
#define FDSP_AMR_MODE_SHIFT_B(n) (2u * ((n) - 4u) + 8u)
#define FDSP_AMR_BK0_SHIFT 16u
#define FDSP_AMR_BK1_SHIFT 21u
#define FDSP_AMR_BK_MASK 0x1fu

/* FPCR */
#define FDSP_FPCR_RM_MASK 0x3u
#define FDSP_FPCR_RM_NEAREST 0u
#define FDSP_FPCR_RM_ZERO 1u
#define FDSP_FPCR_RM_DOWN 2u
#define FDSP_FPCR_RM_UP 3u
#define FDSP_FPCR_INVALID (1u << 4)
#define FDSP_FPCR_OVERFLOW (1u << 5)
#define FDSP_FPCR_UNDERFLOW (1u << 6)
#define FDSP_FPCR_INEXACT (1u << 7)

/* IRQS and NRQS: entry k from 1 to 5 */
#define FDSP_RQS_VALID(k) (1u << ((k) - 1u))
#define FDSP_RQS_KIND_SHIFT(k) (2u * (k) + 3u)
#define FDSP_RQS_KIND_MASK(k) (3u << FDSP_RQS_KIND_SHIFT(k))
#define FDSP_BR_NORMAL 0u
#define FDSP_BR_IRP 1u
#define FDSP_BR_NRP 2u

/* Vectors, each 32 bytes from VTB */
#define FDSP_VEC_RESET 0u
#define FDSP_VEC_NMI 1u
#define FDSP_VEC_EXC 2u
#define FDSP_VEC_INT(n) (n)
#define FDSP_VEC_OFFSET(v) (32u * (v))

#endif
