// Local search that lowers the closed block 4- and 6-cycles of the base matrix.
// We keep, for every ordered row pair (a, b), the histogram of the differences
// s(a) - s(b) over the columns and of the two-step differences a -> m -> b over
// pairs of distinct columns. With one column taken out of both, the cycles that
// any new shift or placement of that column would close can be read directly.
// Moves either anneal single shifts or place whole columns again.

#include <inttypes.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define LAYERS 6
#define COLUMNS 72
#define INFO_COLUMNS 66
#define MAX_Z 512

// A 4-cycle always costs more than any number of 6-cycles.
#define WEIGHT_4 100000

static int z;
static int base[LAYERS][COLUMNS];
static int32_t differences[LAYERS][LAYERS][MAX_Z];
static int32_t paths[LAYERS][LAYERS][MAX_Z];

// xorshift64*, so a seed gives the same search on every machine
static uint64_t rng_state;

static uint64_t next_random(void) {
  rng_state ^= rng_state >> 12;
  rng_state ^= rng_state << 25;
  rng_state ^= rng_state >> 27;
  return rng_state * 2685821657736338717ull;
}

static double next_uniform(void) { return (next_random() >> 11) * (1.0 / 9007199254740992.0); }

static int wrap(int value) { return ((value % z) + z) % z; }

// Column in or out of the histograms
static void update_column(int column, int sign) {
  int rows[LAYERS];
  int count = 0;
  for (int k = 0; k < LAYERS; k++)
    if (base[k][column] >= 0) rows[count++] = k;

  // Differences leave first and come back last, so the paths never pair the
  // column with itself.
  if (sign < 0)
    for (int i = 0; i < count; i++)
      for (int j = 0; j < count; j++)
        if (i != j) differences[rows[i]][rows[j]][wrap(base[rows[i]][column] - base[rows[j]][column])]--;

  for (int i = 0; i < count; i++) {
    for (int j = 0; j < count; j++) {
      if (i == j) continue;
      int a = rows[i];
      int m = rows[j];
      int shift = wrap(base[a][column] - base[m][column]);
      for (int b = 0; b < LAYERS; b++) {
        if (b == a || b == m) continue;
        // column as the first step a -> m, then m -> b
        int32_t *target = paths[a][b];
        const int32_t *source = differences[m][b];
        for (int d = 0; d < z; d++) target[(d + shift) & (z - 1)] += sign * source[d];
        // column as the second step b -> a -> m
        target = paths[b][m];
        source = differences[b][a];
        for (int d = 0; d < z; d++) target[(d + shift) & (z - 1)] += sign * source[d];
      }
    }
  }

  if (sign > 0)
    for (int i = 0; i < count; i++)
      for (int j = 0; j < count; j++)
        if (i != j) differences[rows[i]][rows[j]][wrap(base[rows[i]][column] - base[rows[j]][column])]++;
}

// Cost of every value of base[row][column], with the column out of the tables
static void value_costs(int row, int column, int64_t *cost) {
  for (int v = 0; v < z; v++) cost[v] = 0;
  for (int b = 0; b < LAYERS; b++) {
    if (b == row || base[b][column] < 0) continue;
    const int32_t *closed_4 = differences[row][b];
    const int32_t *closed_6 = paths[row][b];
    for (int v = 0; v < z; v++) {
      int d = (v - base[b][column]) & (z - 1);
      cost[v] += (int64_t)WEIGHT_4 * closed_4[d] + closed_6[d];
    }
  }
}

// Closed cycles through one column, which must be out of the tables
static void column_cycles(int column, int64_t *count_4, int64_t *count_6) {
  *count_4 = 0;
  *count_6 = 0;
  for (int a = 0; a < LAYERS; a++) {
    if (base[a][column] < 0) continue;
    for (int b = a + 1; b < LAYERS; b++) {
      if (base[b][column] < 0) continue;
      int d = wrap(base[a][column] - base[b][column]);
      *count_4 += differences[a][b][d];
      *count_6 += paths[a][b][d];
    }
  }
}

// Whole-matrix totals: every 6-cycle is seen from each of its three columns.
static void totals(int64_t *count_4, int64_t *count_6, int64_t *per_column) {
  int64_t sum_4 = 0;
  int64_t sum_6 = 0;
  for (int c = 0; c < COLUMNS; c++) {
    int64_t c4, c6;
    update_column(c, -1);
    column_cycles(c, &c4, &c6);
    update_column(c, 1);
    if (per_column) per_column[c] = c6;
    sum_4 += c4;
    sum_6 += c6;
  }
  *count_4 = sum_4 / 2;
  *count_6 = sum_6 / 3;
}

// Placement of a whole column, which must be out of the tables. The column
// offset changes no cycle, so its top row keeps its shift and the other three
// rows take every value. The new placement is a uniform random choice among
// those within slack of the best one.
static int64_t place_column(int column, int64_t slack) {
  int rows[4];
  int count = 0;
  for (int k = 0; k < LAYERS; k++)
    if (base[k][column] >= 0) rows[count++] = k;

  // Pair costs by the difference s(first) - s(second)
  static int64_t pair_cost[4][4][MAX_Z];
  for (int i = 0; i < count; i++)
    for (int j = i + 1; j < count; j++)
      for (int d = 0; d < z; d++)
        pair_cost[i][j][d] = (int64_t)WEIGHT_4 * differences[rows[i]][rows[j]][d] + paths[rows[i]][rows[j]][d];

  // Pass 0 finds the best cost and pass 1 draws among the placements in reach.
  int mask = z - 1;
  int64_t best = INT64_MAX;
  int64_t limit = INT64_MAX;
  int64_t ties = 0;
  int chosen_u = 0;
  int chosen_v = 0;
  int chosen_w = 0;
  int64_t chosen = 0;
  int64_t first[MAX_Z];
  int64_t second[MAX_Z];
  for (int pass = 0; pass < 2; pass++) {
    if (pass == 1) limit = best + slack;
    for (int u = 0; u < z; u++) {
      int64_t bound = pass == 0 ? best : limit;
      int64_t row_cost = pair_cost[0][1][(-u) & mask];
      if (row_cost > bound) continue;
      for (int v = 0; v < z; v++) first[v] = row_cost + pair_cost[0][2][(-v) & mask] + pair_cost[1][2][(u - v) & mask];
      for (int w = 0; w < z; w++) second[w] = pair_cost[0][3][(-w) & mask] + pair_cost[1][3][(u - w) & mask];
      const int64_t *closing = pair_cost[2][3];
      for (int v = 0; v < z; v++) {
        if (first[v] > (pass == 0 ? best : limit)) continue;
        for (int w = 0; w < z; w++) {
          int64_t total = first[v] + second[w] + closing[(v - w) & mask];
          if (pass == 0) {
            if (total < best) best = total;
            continue;
          }
          if (total > limit) continue;
          ties++;
          if (next_random() % (uint64_t)ties == 0) {
            chosen_u = u;
            chosen_v = v;
            chosen_w = w;
            chosen = total;
          }
        }
      }
    }
  }

  int offset = base[rows[0]][column];
  base[rows[1]][column] = (chosen_u + offset) & mask;
  base[rows[2]][column] = (chosen_v + offset) & mask;
  base[rows[3]][column] = (chosen_w + offset) & mask;
  return chosen;
}

static void print_base(FILE *out) {
  fprintf(out, "%d\n", z);
  for (int k = 0; k < LAYERS; k++) {
    for (int c = 0; c < COLUMNS; c++) fprintf(out, "%s%d", c ? " " : "", base[k][c]);
    fprintf(out, "\n");
  }
}

int main(int argc, char **argv) {
  if (argc != 5) {
    fprintf(stderr, "usage: %s seed moves first-temperature last-temperature < base > base\n", argv[0]);
    fprintf(stderr, "a last temperature of 0 places whole columns, the first temperature then being\n"
                    "the probability of a slack of one cycle\n");
    return 2;
  }
  uint64_t seed = strtoull(argv[1], NULL, 0);
  int64_t moves = strtoll(argv[2], NULL, 0);
  double first_temperature = strtod(argv[3], NULL);
  double last_temperature = strtod(argv[4], NULL);
  rng_state = seed * 0x9e3779b97f4a7c15ull + 1;

  if (scanf("%d", &z) != 1 || z < 8 || z > MAX_Z || (z & (z - 1))) {
    fprintf(stderr, "bad Z\n");
    return 2;
  }
  for (int k = 0; k < LAYERS; k++)
    for (int c = 0; c < COLUMNS; c++)
      if (scanf("%d", &base[k][c]) != 1 || base[k][c] >= z) {
        fprintf(stderr, "bad base matrix\n");
        return 2;
      }

  for (int c = 0; c < COLUMNS; c++) update_column(c, 1);
  int64_t count_4, count_6;
  totals(&count_4, &count_6, NULL);
  fprintf(stderr, "start: %" PRId64 " 4-cycles, %" PRId64 " 6-cycles\n", count_4, count_6);

  // Energy counts each closed 6-cycle once and each 4-cycle at WEIGHT_4.
  int64_t energy = WEIGHT_4 * count_4 + count_6;
  int64_t best_energy = energy;
  int best[LAYERS][COLUMNS];
  memcpy(best, base, sizeof best);
  int64_t cost[MAX_Z];

  // Geometric cooling from the first to the last temperature
  for (int64_t move = 0; move < moves; move++) {
    double temperature = first_temperature * pow(last_temperature / first_temperature, (double)move / moves);
    int column = (int)(next_random() % INFO_COLUMNS);
    if (last_temperature == 0) {
      int64_t before_4, before_6;
      update_column(column, -1);
      column_cycles(column, &before_4, &before_6);
      int64_t after = place_column(column, next_uniform() < first_temperature ? 1 : 0);
      update_column(column, 1);
      energy += after - (WEIGHT_4 * before_4 + before_6);
      if (energy < best_energy) {
        best_energy = energy;
        memcpy(best, base, sizeof best);
        fprintf(stderr, "move %" PRId64 ": %" PRId64 " 4-cycles, %" PRId64 " 6-cycles\n", move,
                best_energy / WEIGHT_4, best_energy % WEIGHT_4);
        if (best_energy == 0) break;
      }
      continue;
    }

    int row;
    do row = (int)(next_random() % LAYERS);
    while (base[row][column] < 0);

    update_column(column, -1);
    value_costs(row, column, cost);
    int current = base[row][column];

    // Heat bath: draw the new value with weight exp(-cost / temperature)
    int64_t lowest = cost[0];
    for (int v = 1; v < z; v++)
      if (cost[v] < lowest) lowest = cost[v];
    double weight[MAX_Z];
    double total = 0.0;
    for (int v = 0; v < z; v++) {
      weight[v] = temperature > 0 ? exp(-(double)(cost[v] - lowest) / temperature) : (cost[v] == lowest);
      total += weight[v];
    }
    double pick = next_uniform() * total;
    int candidate = z - 1;
    for (int v = 0; v < z; v++) {
      pick -= weight[v];
      if (pick < 0) {
        candidate = v;
        break;
      }
    }
    energy += cost[candidate] - cost[current];
    base[row][column] = candidate;
    update_column(column, 1);

    if (moves >= 20 && move % (moves / 20) == 0)
      fprintf(stderr, "move %" PRId64 ": energy %" PRId64 "\n", move, energy);

    if (energy < best_energy) {
      best_energy = energy;
      memcpy(best, base, sizeof best);
      fprintf(stderr, "move %" PRId64 ": %" PRId64 " 4-cycles, %" PRId64 " 6-cycles\n", move,
              best_energy / WEIGHT_4, best_energy % WEIGHT_4);
      if (best_energy == 0) break;
    }
  }

  // Recount from scratch so that the reported figure never rests on the
  // running sum.
  memcpy(base, best, sizeof best);
  memset(differences, 0, sizeof differences);
  memset(paths, 0, sizeof paths);
  for (int c = 0; c < COLUMNS; c++) update_column(c, 1);
  totals(&count_4, &count_6, NULL);
  fprintf(stderr, "best: %" PRId64 " 4-cycles, %" PRId64 " 6-cycles\n", count_4, count_6);
  if (WEIGHT_4 * count_4 + count_6 != best_energy) {
    fprintf(stderr, "running count %" PRId64 " disagrees with the recount\n", best_energy);
    return 1;
  }
  print_base(stdout);
  return 0;
}
