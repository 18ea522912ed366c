# ============================================================================
# model.mk : reference model build and comparison against ffmpeg
# ============================================================================
MODEL_DIR   := dv/model
MODEL_BUILD := build/model
MODEL_SRCS  := $(filter-out %ids_model_main.cpp,$(wildcard $(MODEL_DIR)/*.cpp))
MODEL_HDRS  := $(wildcard $(MODEL_DIR)/*.h)

$(MODEL_BUILD)/libids_model.a: $(MODEL_SRCS) $(MODEL_HDRS)
	mkdir -p $(MODEL_BUILD)/obj
	cd $(MODEL_BUILD)/obj && g++ -std=c++17 -O2 -Wall -c $(addprefix $(CURDIR)/,$(MODEL_SRCS))
	ar rcs $@ $(MODEL_BUILD)/obj/*.o

$(MODEL_BUILD)/ids_model: $(MODEL_BUILD)/libids_model.a $(MODEL_DIR)/ids_model_main.cpp
	g++ -std=c++17 -O2 -Wall -o $@ $(MODEL_DIR)/ids_model_main.cpp $(MODEL_BUILD)/libids_model.a

.PHONY: model model-check
model: $(MODEL_BUILD)/ids_model

# The driver of the stream generator's build is the one model binary of make
# test, so the check reads it instead of compiling the sources again.
model-check: $(BUILD)/streamgen/model/ids_model
	BUILD_DIR=$(abspath $(BUILD))/model MODEL=$(abspath $(BUILD)/streamgen/model/ids_model) \
	  bash $(MODEL_DIR)/check_model.sh

TEST_TARGETS += model-check
