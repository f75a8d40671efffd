# Message passing between the harts

# Hart 1 writes a data word, a fence and a flag word, ROUNDS times with a
# growing count. Hart 0 reads the flag, a fence and the data. Because data is
# written before the flag, data read after a flag value must be at least that
# value. Each round the data and flag sit in separate lines, so a data-port
# miss on one of them lets the other one overtake it unless the fences hold.

#include "bsm_test.h"

  .equ ROUNDS, 200

  .option norelax
  .section .text, "ax"
  .globl main0
main0:
  la s0, mp_data
  la s1, mp_flag
  li s2, 0
  li s3, 0
1:
  lw a1, 0(s1)
  fence r, r
  lw a2, 0(s0)
  bltu a2, a1, 3f
  beq a1, s2, 2f
  addi s3, s3, 1
  mv s2, a1
2:
  li t0, ROUNDS
  bne a1, t0, 1b

  # Some rounds must have been seen in flight
  beqz s3, 4f
  li a0, 0
  ret
3:
  li a0, 1
  ret
4:
  li a0, 2
  ret

  .section .hart1.text, "ax"
  .globl main1
main1:
  la s0, mp_data
  la s1, mp_flag
  li s2, 1
  li s4, ROUNDS
1:
  sw s2, 0(s0)
  fence w, w
  sw s2, 0(s1)

  # Vary the gap to the next round
  andi t0, s2, 7
  slli t0, t0, 2
2:
  addi t0, t0, -1
  bgez t0, 2b
  addi s2, s2, 1
  ble s2, s4, 1b
  li a0, 0
  ret

  .section .shared, "aw", @nobits
  .balign 64
mp_data:
  .zero 64
mp_flag:
  .zero 64
