# Two loads of one address against the other hart's stores

# Hart 1 stores a growing count to one doubleword. Hart 0 loads it twice in
# program order, and the address of the first load waits for a divide, so the
# second load executes first. The second load must never return an older
# count than the first.

#include "bsm_test.h"

  .equ COUNT, 400
  .equ CHECKS, 150

  .option norelax
  .section .text, "ax"
  .globl main0
main0:
  la s0, corr_word
  li s1, CHECKS
  li s4, 0
1:
  # The first address is s0 plus a zero that a divide computes
  li t0, 5
  li t1, 7
  div t2, t0, t1
  add t3, s0, t2
  ld a1, 0(t3)
  ld a2, 0(s0)
  bltu a2, a1, 2f
  add s4, s4, a2
  addi s1, s1, -1
  bnez s1, 1b
  li a0, 0
  ret
2:
  li a0, 1
  ret

  .section .hart1.text, "ax"
  .globl main1
main1:
  la s0, corr_word
  li s1, 1
  li s2, COUNT
1:
  sd s1, 0(s0)
  andi t0, s1, 3
2:
  addi t0, t0, -1
  bgez t0, 2b
  addi s1, s1, 1
  ble s1, s2, 1b
  li a0, 0
  ret

  .section .shared, "aw", @nobits
  .balign 64
corr_word:
  .zero 64
