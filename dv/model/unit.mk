# ============================================================================
# unit.mk : reference model, scene generator and model self-tests
# ============================================================================

MODEL_DIR        := $(ROOT)/dv/model
MODEL_BUILD      := $(BUILD)/model
MODEL_CXX        ?= g++
MODEL_CXXFLAGS   ?= -std=c++17 -O2 -Wall -Wextra -Werror -ffp-contract=off
MODEL_PYTHON     ?= python3
MODEL_BAND       ?= 32
MODEL_DEPTH_BITS ?= 12
MODEL_MESH_ROWS  ?= 32
MODEL_SCENES     := $(MODEL_BUILD)/scenes_b$(MODEL_BAND)_d$(MODEL_DEPTH_BITS)

MODEL_SOURCES    := fdb_fixed.cpp fdb_double.cpp fdb_xfm_model.cpp fdb_model.cpp fdb_temporal.cpp
MODEL_HEADERS    := $(MODEL_DIR)/fdb_model.h $(MODEL_DIR)/fdb_internal.h
MODEL_OBJECTS    := $(MODEL_SOURCES:%.cpp=$(MODEL_BUILD)/obj/%.o)

# Library and include folder for harnesses that link the model
MODEL_LIB        := $(MODEL_BUILD)/libfdb_model.a
MODEL_INC        := $(MODEL_DIR)

.PHONY: model scenes-model test-model
TEST_TARGETS += test-model

model: $(MODEL_LIB) $(MODEL_BUILD)/fdb_ref

$(MODEL_BUILD)/obj/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HEADERS)
	@mkdir -p $(dir $@)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJECTS)
	rm -f $@
	ar rcs $@ $^

$(MODEL_BUILD)/fdb_ref: $(MODEL_DIR)/fdb_ref.cpp $(MODEL_LIB)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $< $(MODEL_LIB) -o $@

$(MODEL_BUILD)/fdb_model_test: $(MODEL_DIR)/fdb_model_test.cpp $(MODEL_LIB)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $< $(MODEL_LIB) -o $@

# Scenes are rendered at test time into the build folder
$(MODEL_SCENES)/.done: $(ROOT)/dv/scenes/raycast.py $(ROOT)/dv/scenes/mesh_grid.py \
                       $(ROOT)/dv/scenes/strip_motion.py
	rm -rf $(MODEL_SCENES)
	$(MODEL_PYTHON) $< --out $(MODEL_SCENES) --band $(MODEL_BAND) --depth-bits $(MODEL_DEPTH_BITS)
	touch $@

scenes-model: $(MODEL_SCENES)/.done

test-model: $(MODEL_BUILD)/fdb_ref $(MODEL_BUILD)/fdb_model_test $(MODEL_SCENES)/.done
	@set -e; for scene in $(MODEL_SCENES)/*/; do \
	  $(MODEL_BUILD)/fdb_ref --band $(MODEL_BAND) --depth-bits $(MODEL_DEPTH_BITS) \
	    --mesh-rows $(MODEL_MESH_ROWS) $$scene; \
	done
	$(MODEL_BUILD)/fdb_model_test $(MODEL_SCENES) --band $(MODEL_BAND) --depth-bits $(MODEL_DEPTH_BITS) \
	  --mesh-rows $(MODEL_MESH_ROWS)
