#define MSTATUS_MPP  (3 << 11)
#define MPP_S        (1 << 11)
#define CAUSE_ECALL_S 9
#define BATCH_BYTES  16
#define ENTRY_BYTES  48

  .section .text.init, "ax"
  .globl _start
_start:
  la t0, trap_entry
  csrw mtvec, t0
  csrw medeleg, zero
  csrw mideleg, zero
  csrw mie, zero

  # supervisor reaches every address
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0

  # page tables and data words
  la t0, image_begin
  la t1, image_end
1:
  bgeu t0, t1, 2f
  ld t2, 0(t0)
  ld t3, 8(t0)
  sd t3, 0(t2)
  addi t0, t0, 16
  j 1b
2:
  la s1, batch_list

  # each batch runs in S mode under its own satp and returns with an ecall
next_batch:
  la t0, batch_list_end
  bgeu s1, t0, finish
  ld t1, 0(s1)
  ld s2, 8(s1)
  addi s3, s1, BATCH_BYTES
  csrw satp, t1
  sfence.vma
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MPP_S
  csrs mstatus, t0
  la t0, remap_batch
  csrw mepc, t0
  mret

  .globl finish
finish:
  li t0, 1
  la t1, tohost
  sd t0, 0(t1)
3:
  j 3b

  # Only the ecall that ends a batch is expected. Any other trap stops the run
  # before the end label, which the log check reports.
  .balign 4
trap_entry:
  csrr t0, mcause
  li t1, CAUSE_ECALL_S
  bne t0, t1, 4f
  li t0, ENTRY_BYTES
  mul t0, t0, s2
  add s1, s3, t0
  j next_batch
4:
  li t0, 3
  la t1, tohost
  sd t0, 0(t1)
5:
  j 5b

  # S mode: load through every page so that its translation is cached, point
  # the leaves at new frames, invalidate each page and load through it again
  .globl remap_batch
remap_batch:
  mv t0, s3
  mv t1, s2
10:
  beqz t1, 11f
  ld t2, 0(t0)
  .globl remap_before
remap_before:
  ld a1, 0(t2)
  addi t0, t0, ENTRY_BYTES
  addi t1, t1, -1
  j 10b
11:
  mv t0, s3
  mv t1, s2
12:
  beqz t1, 13f
  ld t2, 8(t0)
  ld t3, 16(t0)
  sd t3, 0(t2)
  addi t0, t0, ENTRY_BYTES
  addi t1, t1, -1
  j 12b
13:
  sfence.w.inval
  mv t0, s3
  mv t1, s2
14:
  beqz t1, 20f
  ld t2, 24(t0)
  ld t3, 32(t0)
  ld t4, 40(t0)
  li t5, 1
  beq t4, t5, 16f
  li t5, 2
  beq t4, t5, 17f
  li t5, 3
  beq t4, t5, 18f
  sinval.vma t2, t3
  j 19f
16:
  sinval.vma t2, zero
  j 19f
17:
  sinval.vma zero, t3
  j 19f
18:
  sinval.vma zero, zero
19:
  addi t0, t0, ENTRY_BYTES
  addi t1, t1, -1
  j 14b
20:
  sfence.inval.ir
  mv t0, s3
  mv t1, s2
21:
  beqz t1, 22f
  ld t2, 0(t0)
  .globl remap_after
remap_after:
  ld a1, 0(t2)
  addi t0, t0, ENTRY_BYTES
  addi t1, t1, -1
  j 21b
22:
  ecall

  .section .tohost, "aw", @progbits
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .balign 64
  .globl fromhost
fromhost:
  .dword 0
