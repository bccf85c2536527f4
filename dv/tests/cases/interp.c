// Bytecode interpreter with table dispatch

enum opcode { OP_LOAD, OP_ADD, OP_SUB, OP_MUL, OP_JNZ, OP_STORE, OP_HALT };

struct instruction {
  unsigned char op;
  unsigned char dest;
  unsigned char source;
  signed char immediate;
};

// Sum of squares below a bound, counted down in a loop
static const struct instruction program[] = {
    {OP_LOAD, 0, 0, 0},  {OP_LOAD, 1, 0, 1},  {OP_LOAD, 2, 0, 90},
    {OP_STORE, 3, 2, 0}, {OP_MUL, 3, 2, 0},   {OP_ADD, 0, 3, 0},
    {OP_SUB, 2, 1, 0},   {OP_JNZ, 2, 0, -5},  {OP_HALT, 0, 0, 0},
};

static long registers[8];
static long memory[16];

static long run(void) {
  static void *const dispatch[] = {&&do_load, &&do_add, &&do_sub, &&do_mul,
                                   &&do_jnz,  &&do_store, &&do_halt};
  const struct instruction *pc = program;
  goto *dispatch[pc->op];
do_load:
  registers[pc->dest] = pc->immediate;
  pc++;
  goto *dispatch[pc->op];
do_add:
  registers[pc->dest] += registers[pc->source];
  pc++;
  goto *dispatch[pc->op];
do_sub:
  registers[pc->dest] -= registers[pc->source];
  pc++;
  goto *dispatch[pc->op];
do_mul:
  registers[pc->dest] = registers[pc->dest] * registers[pc->dest];
  pc++;
  goto *dispatch[pc->op];
do_jnz:
  pc = registers[pc->dest] != 0 ? pc + pc->immediate : pc + 1;
  goto *dispatch[pc->op];
do_store:
  memory[pc->dest] = registers[pc->source];
  registers[pc->dest] = memory[pc->dest];
  pc++;
  goto *dispatch[pc->op];
do_halt:
  return registers[0];
}

int main(void) {
  long total = 0;
  for (int i = 0; i < 9; i++) {
    total += run();
  }
  return (int)(total & 1);
}
