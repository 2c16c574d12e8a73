/* Linked-list walk with inserts and removals */

#include <stdint.h>

struct node {
    struct node *next;
    uint32_t key;
    uint16_t weight;
    int8_t bias;
    uint8_t flags;
};

static struct node pool[96];
static struct node *head;
static volatile uint64_t result;

static uint32_t next_random(uint32_t *state)
{
    *state = *state * 1103515245u + 12345u;
    return *state >> 8;
}

int main(void)
{
    uint32_t state = 17;

    /* Link the pool in a scrambled order */
    head = 0;
    for (int i = 0; i < 96; i++) {
        struct node *node = &pool[(i * 37) % 96];
        node->key = next_random(&state);
        node->weight = (uint16_t)(node->key >> 3);
        node->bias = (int8_t)(node->key >> 11);
        node->flags = 0;
        node->next = head;
        head = node;
    }

    /* Walk, marking and summing */
    int64_t sum = 0;
    for (int pass = 0; pass < 3; pass++) {
        for (struct node *node = head; node; node = node->next) {
            sum += node->weight + node->bias;
            node->flags += 1;
        }
    }

    /* Remove every node with an odd key */
    struct node **link = &head;
    int kept = 0;
    while (*link) {
        if ((*link)->key & 1) {
            *link = (*link)->next;
        } else {
            kept++;
            link = &(*link)->next;
        }
    }

    /* Walk again and check the marks */
    int count = 0;
    for (struct node *node = head; node; node = node->next) {
        if (node->flags != 3 || (node->key & 1)) {
            return 2;
        }
        sum ^= node->key;
        count++;
    }
    result = (uint64_t)sum;
    return count == kept ? 0 : 3;
}
