#define MSTATUS_MPRV (1 << 17)
#define STORE_TAG    (0xa5 << 56)
#define POISON       0x5a5a000000000000
#define PROBE_BYTES  72

  .section .text.init, "ax"
  .globl _start
_start:
  la t0, trap_entry
  csrw mtvec, t0
  csrw medeleg, zero
  csrw mideleg, zero
  csrw mie, zero

  # supervisor and user reach every address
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
  la s1, probe_list

  # read back the leaf PTE of the last probe, then restore it
next:
  la t0, pending_pte
  ld t1, 0(t0)
  beqz t1, 7f
  .globl probe_pte
probe_pte:
  ld a1, 0(t1)
  ld t2, 8(t0)
  sd t2, 0(t1)
  sd zero, 0(t0)
7:
  la t0, probe_list_end
  bgeu s1, t0, finish
  .globl probe_begin
probe_begin:
  ld s2, 0(s1)
  ld s3, 8(s1)
  ld s4, 16(s1)
  ld s5, 24(s1)
  ld s6, 32(s1)
  ld s7, 40(s1)
  ld s9, 48(s1)
  ld t3, 56(s1)
  ld t4, 64(s1)
  addi s1, s1, PROBE_BYTES
  la t0, cursor
  sd s1, 0(t0)
  la t0, pending_pte
  sd t3, 0(t0)
  sd t4, 8(t0)

  csrw menvcfg, s9
  csrw satp, s5
  sfence.vma
  fence.i
  csrw mstatus, s4
  li t1, MSTATUS_MPRV
  beqz s6, fetch
  li t0, 1
  beq s6, t0, load

  # store a tagged word, then look at the expected physical word and restore it
  li t2, STORE_TAG
  or t2, t2, s2
  beqz s7, 3f
  ld s8, 0(s7)
3:
  csrs mstatus, t1
  .globl probe_store
probe_store:
  sd t2, 0(s3)
  csrc mstatus, t1
  beqz s7, next
  .globl probe_check
probe_check:
  ld a0, 0(s7)
  sd s8, 0(s7)
  j next

load:
  csrs mstatus, t1
  .globl probe_load
probe_load:
  ld a0, 0(s3)
  csrc mstatus, t1
  j next

  # Every register holds a non-canonical address before the drop, so that code
  # fetched from a wrong page faults on its first memory access.
fetch:
  csrw mepc, s3
  li x1, POISON
  .irp reg, 2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  mv x\reg, x1
  .endr
  mret

  .globl finish
finish:
  li t0, 1
  la t1, tohost
  sd t0, 0(t1)
4:
  j 4b

  # A trap is expected from S or U mode or at a probe. Any other trap stops
  # the run before the end label, which the log check reports.
  .balign 4
trap_entry:
  li t0, MSTATUS_MPRV
  csrc mstatus, t0
  csrr t0, mstatus
  srli t0, t0, 11
  andi t0, t0, 3
  li t1, 3
  bne t0, t1, 5f
  csrr t0, mepc
  la t1, probe_load
  beq t0, t1, 5f
  la t1, probe_store
  beq t0, t1, 5f
  li t0, 3
  la t1, tohost
  sd t0, 0(t1)
6:
  j 6b
5:
  la t0, cursor
  ld s1, 0(t0)
  j next

  .section .tohost, "aw", @progbits
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .balign 64
  .globl fromhost
fromhost:
  .dword 0

  .section .bss
  .balign 8
cursor:
  .dword 0
pending_pte:
  .dword 0, 0
