// Five-point stencil with constant coefficients

#define SIZE 24

static int grid[SIZE * SIZE];
static int next[SIZE * SIZE];
static int coefficients[6] = {4, 1, 1, 1, 1, 3};

// Coefficients are reloaded on every point because the stores may alias them
__attribute__((noinline)) static void smooth(const int *weight, const int *source, int *target) {
  for (int row = 1; row < SIZE - 1; row++) {
    for (int column = 1; column < SIZE - 1; column++) {
      int here = row * SIZE + column;
      int value = weight[0] * source[here] + weight[1] * source[here - SIZE] +
                  weight[2] * source[here + SIZE] + weight[3] * source[here - 1] +
                  weight[4] * source[here + 1];
      target[here] = value >> weight[5];
    }
  }
}

int main(void) {
  // Seed a hot spot on a flat field
  for (int row = 0; row < SIZE; row++) {
    for (int column = 0; column < SIZE; column++) {
      int hot = row > 8 && row < 14 && column > 8 && column < 14;
      grid[row * SIZE + column] = hot ? 800 : 16;
    }
  }

  for (int step = 0; step < 4; step++) {
    smooth(coefficients, grid, next);
    smooth(coefficients, next, grid);
  }
  return grid[SIZE * SIZE / 2] & 1;
}
