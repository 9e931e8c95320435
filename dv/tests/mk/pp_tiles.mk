# ============================================================================
# pp_tiles.mk  Small-tile bias and rescale case lists
# ============================================================================

# Bias and rescale vectors along N and M over many small tiles at K of 1 or
# 2, both cores, back to back; written by dv/model/gen_tile_cases.py
PP_TILE_CASES := pp_tile_vectors_fi32 pp_tile_mixed_fi32 pp_tile_modes_mx8 pp_tile_rotary \
                 pp_tile_combine pp_tile_segments pp_tile_b2b pp_tile_post pp_tile_rand_s1 \
                 pp_tile_rand_s2
PP_TILE_MODES := pp_tile_b2b--backpressure pp_tile_rand_s2--backpressure

TOP_CASES     += $(PP_TILE_CASES)
TOP_MODES     += $(PP_TILE_MODES)
