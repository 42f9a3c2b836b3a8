# M-mode entry, trap catcher and the access routine

#define MSTATUS_MPP  (3 << 11)
#define MSTATUS_MPRV (1 << 17)
#define MSTATUS_MPV  (1 << 39)

#define CSR_MTINST 0x34a
#define CSR_MTVAL2 0x34b

    .option norvc

    .section .text.start, "ax"
    .globl _start
_start:
    la      sp, stack_top
    la      t0, trap_entry
    csrw    mtvec, t0
    csrw    medeleg, zero
    csrw    mideleg, zero
    csrw    mie, zero

    # One PMP region opens all memory to S and U
    li      t0, -1
    srli    t0, t0, 10
    csrw    pmpaddr0, t0
    li      t0, 0x1f
    csrw    pmpcfg0, t0

    la      t0, bss_start
    la      t1, bss_end
1:  bgeu    t0, t1, 2f
    sd      zero, 0(t0)
    addi    t0, t0, 8
    j       1b
2:
    call    main
    call    xcheck_exit
3:  j       3b

    .text

# uint64_t xcheck_access(int kind, uint64_t va, uint64_t value, uint64_t status)
# kind 0 loads, 1 stores, 2 jumps to va in the mode given by status. The
# caller's registers are kept in access_context so that a trap can return
# from this call.
    .globl xcheck_access
xcheck_access:
    la      t0, access_context
    sd      ra, 0(t0)
    sd      sp, 8(t0)
    sd      s0, 16(t0)
    sd      s1, 24(t0)
    sd      s2, 32(t0)
    sd      s3, 40(t0)
    sd      s4, 48(t0)
    sd      s5, 56(t0)
    sd      s6, 64(t0)
    sd      s7, 72(t0)
    sd      s8, 80(t0)
    sd      s9, 88(t0)
    sd      s10, 96(t0)
    sd      s11, 104(t0)
    li      t1, 1
    sd      t1, 112(t0)
    mv      t2, a0
    li      t1, 2
    beq     t2, t1, access_fetch

    csrs    mstatus, a3
    bnez    t2, access_store
    ld      a0, 0(a1)
    j       access_done
access_store:
    sd      a2, 0(a1)
    li      a0, 0
access_done:
    li      t1, MSTATUS_MPRV
    csrc    mstatus, t1
    la      t0, access_context
    sd      zero, 112(t0)
    ret

access_fetch:
    csrw    mepc, a1
    csrs    mstatus, a3
    mret

# Every trap records its CSRs and returns from xcheck_access to its caller
    .align  4
trap_entry:
    li      t0, MSTATUS_MPRV
    csrc    mstatus, t0
    la      t0, xcheck_trap
    li      t1, 1
    sd      t1, 0(t0)
    csrr    t1, mcause
    sd      t1, 8(t0)
    csrr    t1, mtval
    sd      t1, 16(t0)
    csrr    t1, CSR_MTVAL2
    sd      t1, 24(t0)
    csrr    t1, CSR_MTINST
    sd      t1, 32(t0)
    csrr    t1, mstatus
    sd      t1, 40(t0)
    csrr    t1, mepc
    sd      t1, 48(t0)
    sd      a0, 56(t0)

    li      t1, MSTATUS_MPP
    csrs    mstatus, t1
    li      t1, MSTATUS_MPV
    csrc    mstatus, t1

    la      t0, access_context
    ld      t1, 112(t0)
    beqz    t1, trap_unexpected
    sd      zero, 112(t0)
    ld      ra, 0(t0)
    ld      sp, 8(t0)
    ld      s0, 16(t0)
    ld      s1, 24(t0)
    ld      s2, 32(t0)
    ld      s3, 40(t0)
    ld      s4, 48(t0)
    ld      s5, 56(t0)
    ld      s6, 64(t0)
    ld      s7, 72(t0)
    ld      s8, 80(t0)
    ld      s9, 88(t0)
    ld      s10, 96(t0)
    ld      s11, 104(t0)
    li      a0, 0
    ret

trap_unexpected:
    la      sp, stack_top
    call    xcheck_unexpected_trap
4:  j       4b

    .bss
    .align  3
access_context:
    .zero   120
    .globl  xcheck_trap
xcheck_trap:
    .zero   64

    .section .tohost, "aw", @progbits
    .align  6
    .globl  tohost
tohost:
    .dword  0
    .align  6
    .globl  fromhost
fromhost:
    .dword  0
