#include <cstdio>
#include <cstdlib>
#include <cstring>
#include "svdpi.h"

extern "C" {
void bf_tb_card_node(int level, int addr, svBit write, svBitVecVal* code);
void bf_tb_card_group(int addr, svBit write, svBitVecVal* code);
void bf_tb_card_nh(int addr, svBit write, svBitVecVal* code);
svBit bf_tb_card_is_free(int level, int index);
void bf_tb_card_acl_row(int tuple, int way, int addr, svBit write, svBitVecVal* code);
void bf_tb_card_host(svBit table_b, int way, int addr, svBit write, svBitVecVal* code);
}

namespace {

const int MAX_CARDS = 8;
svScope card_scopes[MAX_CARDS];

// runs one exported function of a card in that card's scope, 1 when the card is not there
template <typename Call>
int in_card(int card, Call call) {
  if (card < 0 || card >= MAX_CARDS || !card_scopes[card]) return 1;
  const svScope previous = svSetScope(card_scopes[card]);
  call();
  svSetScope(previous);
  return 0;
}

}  // namespace

// the card index is the generate index g_card[N] in the instance path
extern "C" void bf_tb_card_register(const char* path) {
  const char* at = strstr(path, "g_card[");
  const int card = at ? atoi(at + strlen("g_card[")) : -1;
  if (card < 0 || card >= MAX_CARDS) {
    fprintf(stderr, "bf_tb_card_register: no card index in %s\n", path);
    abort();
  }
  card_scopes[card] = svGetScope();
}

extern "C" int bf_tb_node(int card, int level, int addr, svBit write, svBitVecVal* code) {
  return in_card(card, [&] { bf_tb_card_node(level, addr, write, code); });
}

extern "C" int bf_tb_group(int card, int addr, svBit write, svBitVecVal* code) {
  return in_card(card, [&] { bf_tb_card_group(addr, write, code); });
}

extern "C" int bf_tb_nh(int card, int addr, svBit write, svBitVecVal* code) {
  return in_card(card, [&] { bf_tb_card_nh(addr, write, code); });
}

extern "C" int bf_tb_is_free(int card, int level, int index, svBit* result) {
  return in_card(card, [&] { *result = bf_tb_card_is_free(level, index); });
}

extern "C" int bf_tb_acl_row(int card, int tuple, int way, int addr, svBit write, svBitVecVal* code) {
  return in_card(card, [&] { bf_tb_card_acl_row(tuple, way, addr, write, code); });
}

extern "C" int bf_tb_host(int card, svBit table_b, int way, int addr, svBit write, svBitVecVal* code) {
  return in_card(card, [&] { bf_tb_card_host(table_b, way, addr, write, code); });
}
