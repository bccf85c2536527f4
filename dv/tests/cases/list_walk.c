// Linked-list walks over lists of several lengths

#define NODE_COUNT 96
#define ROUNDS 150

struct node {
  struct node *next;
  long key;
  long weight;
  int kind;
};

static struct node pool[NODE_COUNT];
static struct node *heads[6];
static const int lengths[6] = {1, 2, 3, 4, 7, 79};

// Link lengths[i] nodes into a ring, scattered through the pool
static void build(void) {
  int used = 0;
  for (int list = 0; list < 6; list++) {
    int first = used;
    for (int i = 0; i < lengths[list]; i++) {
      int here = first + (i * 5) % lengths[list];
      int after = first + ((i + 1) * 5) % lengths[list];
      pool[here].next = &pool[after];
      pool[here].key = (i % 3) * 100 + list;
      pool[here].weight = 7;
      pool[here].kind = list & 1;
    }
    heads[list] = &pool[first];
    used += lengths[list];
  }
}

// Walk one ring for a fixed number of steps
static long walk(struct node *node, int steps) {
  long sum = 0;
  for (int i = 0; i < steps; i++) {
    if (node->kind) {
      sum += node->key * node->weight;
    } else {
      sum -= node->key;
    }
    node = node->next;
  }
  return sum;
}

int main(void) {
  long total = 0;
  build();
  for (int round = 0; round < ROUNDS; round++) {
    for (int list = 0; list < 6; list++) {
      total += walk(heads[list], 4 + list);
    }
  }
  return (int)(total & 1);
}
