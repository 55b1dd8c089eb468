#include <stdio.h>
#include <stdlib.h>

/* the driver of the top-level testbench, run ahead of the simulation */
extern int mar_drv_init(const char *path);
extern int mar_drv_next(unsigned *addr, unsigned *data, unsigned *mask, unsigned *arg);

/* operations that the gate-level testbench runs */
enum { OP_END = 0, OP_WRITE = 1, OP_READ = 2, OP_POLL = 3, OP_DOORBELL = 4, OP_WAIT = 5,
       OP_CHECK_MEM = 6, OP_CHECK_IRQ = 7, OP_FAIL = 9, OP_MEM32 = 32 };

static FILE *out;

/* descriptor words go into the operation list in the order the driver writes them */
void tb_mem_write32(long long addr, int data) {
  fprintf(out, "%d %llx %08x 0 0\n", OP_MEM32, (unsigned long long)addr, (unsigned)data);
}

void tb_ring(int ctx, long long base, int log2) {
  (void)ctx;
  (void)base;
  (void)log2;
}

int main(int argc, char **argv) {
  unsigned addr, data, mask, arg;
  int op;

  if (argc != 3) {
    fprintf(stderr, "usage: %s stim.txt ops.txt\n", argv[0]);
    return 2;
  }
  out = fopen(argv[2], "w");
  if (!out || !mar_drv_init(argv[1])) {
    fprintf(stderr, "cannot open %s or %s\n", argv[1], argv[2]);
    return 1;
  }

  /* a case that needs triggers, resets, q-channel or idle windows is refused */
  do {
    op = mar_drv_next(&addr, &data, &mask, &arg);
    switch (op) {
      case OP_END:
      case OP_WRITE:
      case OP_READ:
      case OP_POLL:
      case OP_DOORBELL:
      case OP_WAIT:
      case OP_CHECK_MEM:
      case OP_CHECK_IRQ:
        fprintf(out, "%d %x %08x %08x %x\n", op, addr, data, mask, arg);
        break;
      default:
        fprintf(stderr, "operation %d is not run at gate level\n", op);
        fclose(out);
        return 1;
    }
  } while (op != OP_END);

  fclose(out);
  return 0;
}
