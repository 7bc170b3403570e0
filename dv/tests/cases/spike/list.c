#include <stddef.h>
#include <stdint.h>

#define NODES 48

struct node {
  struct node *next;
  int32_t key;
  int16_t weight;
  uint8_t color;
  uint8_t visits;
};

static struct node pool[NODES];
static struct node *head;

static uint8_t palette[8] = {0x81, 0x02, 0xc3, 0x04, 0x85, 0x06, 0xf7, 0x08};

__attribute__((noinline)) static void insert_sorted(struct node *item)
{
  struct node **link = &head;

  while (*link != NULL && (*link)->key < item->key)
    link = &(*link)->next;
  item->next = *link;
  *link = item;
}

__attribute__((noinline)) static int walk(int64_t *key_sum, int64_t *weight_sum, int descending)
{
  int count = 0;

  *key_sum = 0;
  *weight_sum = 0;
  for (struct node *item = head; item != NULL; item = item->next) {
    if (item->next != NULL) {
      if (descending ? item->next->key > item->key : item->next->key < item->key)
        return -1;
    }
    *key_sum += item->key;
    *weight_sum += item->weight;
    item->visits++;
    count++;
  }
  return count;
}

__attribute__((noinline)) static void reverse(void)
{
  struct node *previous = NULL;
  struct node *item = head;

  while (item != NULL) {
    struct node *next = item->next;
    item->next = previous;
    previous = item;
    item = next;
  }
  head = previous;
}

__attribute__((noinline)) static int remove_color(uint8_t color)
{
  struct node **link = &head;
  int removed = 0;

  while (*link != NULL) {
    if ((*link)->color == color) {
      *link = (*link)->next;
      removed++;
    } else {
      link = &(*link)->next;
    }
  }
  return removed;
}

int main(void)
{
  int64_t key_sum;
  int64_t weight_sum;
  int64_t weight_total = 0;
  int failures = 0;
  int marked = 0;

  /* build in a scrambled order, keys are a permutation of -20..27 */
  for (int i = 0; i < NODES; i++) {
    struct node *item = &pool[i];
    int32_t key = (int32_t)((i * 29u + 11u) % NODES) - 20;

    item->key = key;
    item->weight = (int16_t)(key * -1237);
    item->color = palette[i & 7];
    item->visits = 0;
    weight_total += item->weight;
    insert_sorted(item);
  }

  /* ascending walk */
  failures += walk(&key_sum, &weight_sum, 0) != NODES;
  failures += key_sum != 168;
  failures += weight_sum != weight_total;

  /* descending walk */
  reverse();
  failures += walk(&key_sum, &weight_sum, 1) != NODES;
  failures += key_sum != 168;

  /* removal, then a walk of the rest */
  for (int i = 0; i < NODES; i++)
    marked += pool[i].color == palette[6];
  failures += remove_color(palette[6]) != marked;
  failures += walk(&key_sum, &weight_sum, 1) != NODES - marked;

  for (int i = 0; i < NODES; i++)
    failures += pool[i].visits != (pool[i].color == palette[6] ? 2 : 3);

  return failures;
}
