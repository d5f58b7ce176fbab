# Translation cross-check entry and traps

  .option norvc

  .section .text.init, "ax"
  .globl _start
_start:
  la sp, stack_top
  la t0, m_trap
  csrw mtvec, t0
  call main
1:
  j 1b

# Enter a check in the mode already set in mstatus.
# a0 is the access address, a1 the value a store writes and a2 the stub to enter.
  .text
  .globl run_check
run_check:
  la t0, saved
  sd ra, 0(t0)
  sd sp, 8(t0)
  sd s0, 16(t0)
  sd s1, 24(t0)
  sd s2, 32(t0)
  sd s3, 40(t0)
  sd s4, 48(t0)
  sd s5, 56(t0)
  sd s6, 64(t0)
  sd s7, 72(t0)
  sd s8, 80(t0)
  sd s9, 88(t0)
  sd s10, 96(t0)
  sd s11, 104(t0)
  sd gp, 112(t0)
  sd tp, 120(t0)
  li t1, 1
  sd t1, 128(t0)
  csrw mepc, a2
  li t1, 0
  li t2, 0
  li t3, 0
  li t4, 0
  li t5, 0
  li t6, 0
  li s0, 0
  li s1, 0
  mret

# Take every trap that reaches M mode and return to the caller of run_check.
# A trap taken in HS mode arrives as an ecall with t6 set to 1 and its CSRs in t2 to t5.
# A trap outside a check stops the simulator with exit code 3.
  .align 4
m_trap:
  la t0, saved
  ld a3, 128(t0)
  bnez a3, 1f
  li a3, 7
  la t0, tohost
  sd a3, 0(t0)
2:
  j 2b
1:
  sd zero, 128(t0)
  la t0, outcome
  csrr a3, mcause
  sd a3, 0(t0)
  csrr a3, mepc
  sd a3, 8(t0)
  csrr a3, mtval
  sd a3, 16(t0)
  csrr a3, 0x34b
  sd a3, 24(t0)
  sd t1, 32(t0)
  sd t2, 40(t0)
  sd t3, 48(t0)
  sd t4, 56(t0)
  sd t5, 64(t0)
  sd t6, 72(t0)
  la t0, saved
  ld ra, 0(t0)
  ld sp, 8(t0)
  ld s0, 16(t0)
  ld s1, 24(t0)
  ld s2, 32(t0)
  ld s3, 40(t0)
  ld s4, 48(t0)
  ld s5, 56(t0)
  ld s6, 64(t0)
  ld s7, 72(t0)
  ld s8, 80(t0)
  ld s9, 88(t0)
  ld s10, 96(t0)
  ld s11, 104(t0)
  ld gp, 112(t0)
  ld tp, 120(t0)
  ret

# Forward a trap taken in HS mode to M mode
  .align 4
  .globl hs_trap
hs_trap:
  csrr t2, scause
  csrr t3, sepc
  csrr t4, stval
  csrr t5, 0x643
  li t6, 1
  ecall

# Access stubs, entered in the mode under test. Each one ends in an ecall,
# unless the access traps first.
  .align 4
  .globl stub_load
stub_load:
  ld t1, 0(a0)
  ecall

  .globl stub_store
stub_store:
  sd a1, 0(a0)
  ecall

  .globl stub_fetch
stub_fetch:
  jr a0

# hlvx.wu t1, (a0)
  .globl stub_hlvx
stub_hlvx:
  .insn r 0x73, 0x4, 0x34, t1, a0, x3
  ecall

  .bss
  .align 4
saved:
  .zero 136
  .globl outcome
outcome:
  .zero 80
