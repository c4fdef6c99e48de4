/* Register offsets of the firmware header, looked up by their package names */

#include <ctype.h>
#include <regex.h>
#include <stdio.h>
#include <string.h>

#include "../../../sw/cbg_regs.h"

#ifdef __cplusplus
extern "C" {
int cbg_regs_compare(const char *package_name, long long value);
int cbg_regs_finish(const char *package_path, const char *header_path);
void cbg_regs_build_decode(unsigned value, unsigned *sgl, unsigned *compress, unsigned *engines,
                           unsigned *tags, unsigned *other);
}
#endif

#define ENTRY(name) {#name, (long long)(name), 0}

struct header_entry {
  const char *name;
  long long value;
  int checked;
};

static struct header_entry entries[] = {
    ENTRY(CBG_BAR_CAP_LO),
    ENTRY(CBG_BAR_CAP_HI),
    ENTRY(CBG_BAR_VS),
    ENTRY(CBG_BAR_INTMS),
    ENTRY(CBG_BAR_INTMC),
    ENTRY(CBG_BAR_CC),
    ENTRY(CBG_BAR_CSTS),
    ENTRY(CBG_BAR_AQA),
    ENTRY(CBG_BAR_ASQ_LO),
    ENTRY(CBG_BAR_ASQ_HI),
    ENTRY(CBG_BAR_ACQ_LO),
    ENTRY(CBG_BAR_ACQ_HI),
    ENTRY(CBG_BAR_DOORBELL),
    ENTRY(CBG_BAR_DOORBELL_STRIDE),
    ENTRY(CBG_BAR_CAP_LO_VALUE),
    ENTRY(CBG_BAR_CAP_HI_VALUE),
    ENTRY(CBG_BAR_VS_VALUE),
    ENTRY(CBG_ID_CTRL_SGLS_VALUE),
    ENTRY(CBG_CSR_ID),
    ENTRY(CBG_CSR_VERSION),
    ENTRY(CBG_CSR_SIZES0),
    ENTRY(CBG_CSR_SIZES1),
    ENTRY(CBG_CSR_GLB_CTRL),
    ENTRY(CBG_CSR_GLB_WRR),
    ENTRY(CBG_CSR_INDEX_BASE_LO),
    ENTRY(CBG_CSR_INDEX_BASE_HI),
    ENTRY(CBG_CSR_INDEX_BUCKETS),
    ENTRY(CBG_CSR_BLK_TABLE_LO),
    ENTRY(CBG_CSR_BLK_TABLE_HI),
    ENTRY(CBG_CSR_BLK_COUNT_LO),
    ENTRY(CBG_CSR_BLK_COUNT_HI),
    ENTRY(CBG_CSR_RING_BASE_LO),
    ENTRY(CBG_CSR_RING_BASE_HI),
    ENTRY(CBG_CSR_RING_ENTRIES_LO),
    ENTRY(CBG_CSR_RING_ENTRIES_HI),
    ENTRY(CBG_CSR_SLOT_POOL),
    ENTRY(CBG_CSR_SHARED_POOL),
    ENTRY(CBG_CSR_BUILD),
    ENTRY(CBG_CSR_ID_VALUE),
    ENTRY(CBG_CSR_VERSION_VALUE),
    ENTRY(CBG_BUILD_SGL),
    ENTRY(CBG_BUILD_COMPRESS),
    ENTRY(CBG_BUILD_ENGINES_LSB),
    ENTRY(CBG_BUILD_ENGINES_W),
    ENTRY(CBG_BUILD_TAGS_LSB),
    ENTRY(CBG_BUILD_TAGS_W),
    ENTRY(CBG_CSR_STATUS),
    ENTRY(CBG_CSR_SQ_COUNT_QID),
    ENTRY(CBG_CSR_SQ_COUNT),
    ENTRY(CBG_CSR_CLEAN),
    ENTRY(CBG_CSR_RING_HEAD_LO),
    ENTRY(CBG_CSR_RING_HEAD_HI),
    ENTRY(CBG_CSR_RING_TAIL_LO),
    ENTRY(CBG_CSR_RING_TAIL_HI),
    ENTRY(CBG_CSR_RING_LOAD_HEAD_LO),
    ENTRY(CBG_CSR_RING_LOAD_HEAD_HI),
    ENTRY(CBG_CSR_RING_LOAD_TAIL_LO),
    ENTRY(CBG_CSR_RING_LOAD_TAIL_HI),
    ENTRY(CBG_CSR_RING_LOAD),
    ENTRY(CBG_CSR_EVENTS),
    ENTRY(CBG_CSR_EVENT_ENABLE),
    ENTRY(CBG_CSR_CC),
    ENTRY(CBG_CSR_CSTS),
    ENTRY(CBG_CSR_AQA),
    ENTRY(CBG_CSR_ASQ_LO),
    ENTRY(CBG_CSR_ASQ_HI),
    ENTRY(CBG_CSR_ACQ_LO),
    ENTRY(CBG_CSR_ACQ_HI),
    ENTRY(CBG_EVT_BAD_CQ_DOORBELL),
    ENTRY(CBG_EVT_BAD_SQ_DOORBELL),
    ENTRY(CBG_EVT_TABLE_FULL),
    ENTRY(CBG_EVT_DRAM_ERROR),
    ENTRY(CBG_EVT_CQE_ERROR),
    ENTRY(CBG_EVT_FETCH_ERROR),
    ENTRY(CBG_EVT_CC_WRITTEN),
    ENTRY(CBG_EVT_DMA_DONE),
    ENTRY(CBG_EVT_SQE_PENDING),
    ENTRY(CBG_EVT_CT_EARLY),
    ENTRY(CBG_EVENT_BITS),
    ENTRY(CBG_CSR_MBOX_STATUS),
    ENTRY(CBG_CSR_SQE_SLOT),
    ENTRY(CBG_CSR_SQE_POP),
    ENTRY(CBG_CSR_CPL_SLOT),
    ENTRY(CBG_CSR_CPL_DW0),
    ENTRY(CBG_CSR_CPL_STATUS),
    ENTRY(CBG_CSR_CPL_DISCARD),
    ENTRY(CBG_CSR_CPL_PUSH),
    ENTRY(CBG_CSR_LINE_WRITE),
    ENTRY(CBG_CSR_LINE_READ),
    ENTRY(CBG_CSR_DMA_PRP1_LO),
    ENTRY(CBG_CSR_DMA_PRP1_HI),
    ENTRY(CBG_CSR_DMA_PRP2_LO),
    ENTRY(CBG_CSR_DMA_PRP2_HI),
    ENTRY(CBG_CSR_DMA_CTRL),
    ENTRY(CBG_CSR_DMA_START),
    ENTRY(CBG_CSR_DMA_STATUS),
    ENTRY(CBG_CSR_SQE_DWORD),
    ENTRY(CBG_CSR_LINE_DWORD),
    ENTRY(CBG_CSR_STAT),
    ENTRY(CBG_STAT_STRIDE),
    ENTRY(CBG_STAT_CHUNK_HELD),
    ENTRY(CBG_STAT_MSIX_SENT),
    ENTRY(CBG_STAT_BLOCK_FREED),
    ENTRY(CBG_STAT_PIN_FAILED),
    ENTRY(CBG_STAT_CAPACITY_EXCEEDED),
    ENTRY(CBG_STAT_MEDIA_ERROR),
    ENTRY(CBG_STAT_MEDIA_RETRY),
    ENTRY(CBG_STAT_VERIFY_MISMATCH),
    ENTRY(CBG_STAT_CHUNK_ZERO),
    ENTRY(CBG_STAT_CHUNK_DUPLICATE),
    ENTRY(CBG_STAT_CHUNK_UNIQUE),
    ENTRY(CBG_STAT_CMD_ERROR),
    ENTRY(CBG_STAT_CMD_DONE),
    ENTRY(CBG_STAT_HELD_CYCLES),
    ENTRY(CBG_STAT_CT_EARLY),
    ENTRY(CBG_CSR_DOM),
    ENTRY(CBG_DOM_STRIDE),
    ENTRY(CBG_DOM_WEIGHT),
    ENTRY(CBG_DOM_MSHR),
    ENTRY(CBG_DOM_CT_UNIQUE),
    ENTRY(CBG_DOM_CT_DUP),
    ENTRY(CBG_DOM_CT_WAITED),
    ENTRY(CBG_DOM_CT_SHARE),
    ENTRY(CBG_DOM_CT_EARLY),
    ENTRY(CBG_CSR_MIDSTATE),
    ENTRY(CBG_MIDSTATE_STRIDE),
    ENTRY(CBG_CSR_NS),
    ENTRY(CBG_NS_STRIDE),
    ENTRY(CBG_NS_CTRL),
    ENTRY(CBG_NS_SIZE_LO),
    ENTRY(CBG_NS_SIZE_HI),
    ENTRY(CBG_NS_L2P_LO),
    ENTRY(CBG_NS_L2P_HI),
    ENTRY(CBG_NS_SLOTS),
    ENTRY(CBG_NS_FLOORS),
    ENTRY(CBG_NS_WEIGHTS),
    ENTRY(CBG_NS_BYTE_RATE),
    ENTRY(CBG_NS_BYTE_BURST),
    ENTRY(CBG_NS_CMD_RATE),
    ENTRY(CBG_NS_CMD_BURST),
    ENTRY(CBG_NS_BYTE_TOKENS),
    ENTRY(CBG_NS_CMD_TOKENS),
    ENTRY(CBG_CSR_SQ_TABLE),
    ENTRY(CBG_CSR_CQ_TABLE),
    ENTRY(CBG_QUEUE_STRIDE),
};

static const int entry_count = (int)(sizeof(entries) / sizeof(entries[0]));

/* BarCapLo becomes CBG_BAR_CAP_LO */
static void header_name(const char *package_name, char *out, size_t size) {
  size_t length = 0;
  length += (size_t)snprintf(out, size, "CBG");
  for (const char *c = package_name; *c != '\0' && length + 3 < size; c++) {
    if (isupper((unsigned char)*c)) out[length++] = '_';
    out[length++] = (char)toupper((unsigned char)*c);
  }
  out[length] = '\0';
}

static struct header_entry *find(const char *name) {
  for (int i = 0; i < entry_count; i++) {
    if (strcmp(entries[i].name, name) == 0) return &entries[i];
  }
  return NULL;
}

/* 0 when equal, 1 when the header lacks the name, 2 when the values differ */
int cbg_regs_compare(const char *package_name, long long value) {
  char name[128];
  struct header_entry *entry;

  header_name(package_name, name, sizeof(name));
  entry = find(name);
  if (entry == NULL) return 1;
  entry->checked = 1;
  return entry->value == value ? 0 : 2;
}

static int scan(const char *path, const char *pattern, int is_header) {
  FILE *file = fopen(path, "r");
  regex_t regex;
  regmatch_t match[2];
  char line[512];
  char name[128];
  int problems = 0;

  if (file == NULL) {
    fprintf(stderr, "cannot open %s\n", path);
    return 1;
  }
  regcomp(&regex, pattern, REG_EXTENDED);
  while (fgets(line, sizeof(line), file) != NULL) {
    struct header_entry *entry;
    size_t length;

    if (regexec(&regex, line, 2, match, 0) != 0) continue;
    length = (size_t)(match[1].rm_eo - match[1].rm_so);
    if (length >= sizeof(name)) length = sizeof(name) - 1;
    memcpy(name, line + match[1].rm_so, length);
    name[length] = '\0';
    if (is_header) {
      entry = find(name);
    } else {
      char converted[128];
      header_name(name, converted, sizeof(converted));
      entry = find(converted);
    }
    if (entry == NULL || !entry->checked) {
      fprintf(stderr, "%s: %s was not compared\n", path, name);
      problems++;
    }
  }
  regfree(&regex);
  fclose(file);
  return problems;
}

/* Every localparam of the package and every offset of the header must have been compared */
int cbg_regs_finish(const char *package_path, const char *header_path) {
  int problems = 0;
  problems += scan(package_path, "^[[:space:]]*localparam[^=]*[[:space:]]([A-Z][A-Za-z0-9]*)[[:space:]]*=", 0);
  problems += scan(header_path, "^#define[[:space:]]+(CBG_[A-Z0-9_]+)[[:space:]]+[^[:space:]]", 1);
  return problems;
}

/* BUILD as firmware reads it. other keeps every bit that no field claims. */
void cbg_regs_build_decode(unsigned value, unsigned *sgl, unsigned *compress, unsigned *engines,
                           unsigned *tags, unsigned *other) {
  unsigned claimed = (1u << CBG_BUILD_SGL) | (1u << CBG_BUILD_COMPRESS) |
                     (((1u << CBG_BUILD_ENGINES_W) - 1u) << CBG_BUILD_ENGINES_LSB) |
                     (((1u << CBG_BUILD_TAGS_W) - 1u) << CBG_BUILD_TAGS_LSB);
  *sgl = CBG_BUILD_HAS_SGL(value);
  *compress = CBG_BUILD_FIELD(value, CBG_BUILD_COMPRESS, 1u);
  *engines = CBG_BUILD_ENGINES(value);
  *tags = CBG_BUILD_TAGS(value);
  *other = value & ~claimed;
}
