// REGISTER BLOCK UPSETS
// cpn_reg_hook flips bit reg_bit of the register that reg_kind names (of copy
// reg_copy where the register has copies), at the first falling edge from
// reg_after on where it is live, then disarms.
bit reg_armed;
int reg_kind;  // 0 waiting descriptor, 1 descriptor in its handoff, 2 fetch head, 3 record tail,
               // 4 DRING_TAIL, 5 error record at the FIFO head, 6 FIFO read pointer,
               // 7 record status held for its write, 8 record image copy,
               // 9 record address copy, 10 CRING_BASE, 11 tag of the running job
int reg_copy;
int reg_bit;
longint unsigned reg_after;
int unsigned reg_flips;
longint unsigned reg_cycle;
