# Shipped configurations

CONFIGS := full test no_host_map no_cold_stream map4 groups

TEST_GEOMETRY := DIES=2 PLANES=2 PAGES=32 SUPERBLOCKS=64 USER_LBAS=24576 \
  SEG_ENTRIES=1024 SEGMENTS=24 MAP_PAGE_UNITS=1

# The test geometry with the product's 4-unit map pages, which need 4,096-entry
# segments. 24 segments compete for the 16 cache slots, and 256 superblocks keep the
# block writable under the read-only rule with the larger reserve of this map page size.
MAP4_GEOMETRY := DIES=2 PLANES=2 PAGES=32 SUPERBLOCKS=256 USER_LBAS=98304 \
  SEG_ENTRIES=4096 SEGMENTS=24 MAP_PAGE_UNITS=4

# The test geometry with 2,048-unit superblocks, each of two summary groups as at
# full size. It runs collector cases only and is not a shipped configuration.
GROUPS_GEOMETRY := DIES=2 PLANES=2 PAGES=128 SUPERBLOCKS=32 USER_LBAS=24576 \
  SEG_ENTRIES=1024 SEGMENTS=24 MAP_PAGE_UNITS=1

PARAMS_full :=
PARAMS_test := $(TEST_GEOMETRY)
PARAMS_no_host_map := $(TEST_GEOMETRY) HOST_MAP_EN=0
PARAMS_no_cold_stream := $(TEST_GEOMETRY) COLD_STREAM_EN=0
PARAMS_map4 := $(MAP4_GEOMETRY)
PARAMS_groups := $(GROUPS_GEOMETRY)
