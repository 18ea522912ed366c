# ============================================================================
# streamgen.mk : project-made streams against ffmpeg and the model
# ============================================================================
BUILD             ?= build
SG_DIR            := dv/streamgen
SG_BUILD          := $(BUILD)/streamgen
SG_CXXFLAGS       := -std=c++17 -O2 -Wall -Wextra
SG_OBJS           := $(patsubst $(SG_DIR)/%.cpp,$(SG_BUILD)/obj/%.o,$(wildcard $(SG_DIR)/*.cpp))
SG_MODEL_OBJS     := $(patsubst dv/model/%.cpp,$(SG_BUILD)/model/obj/%.o,$(wildcard dv/model/*.cpp))

# ----------------------------------------------------------------------------
# Generator and a private build of the reference model
# ----------------------------------------------------------------------------
$(SG_BUILD)/obj/%.o: $(SG_DIR)/%.cpp $(wildcard $(SG_DIR)/*.h)
	@mkdir -p $(@D)
	$(OBJCACHE) g++ $(SG_CXXFLAGS) -c -o $@ $<

$(SG_BUILD)/ids_streamgen: $(SG_OBJS)
	g++ -o $@ $^

$(SG_BUILD)/model/obj/%.o: dv/model/%.cpp $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	$(OBJCACHE) g++ -std=c++17 -O2 -Wall -c -o $@ $<

$(SG_BUILD)/model/ids_model: $(SG_MODEL_OBJS)
	g++ -o $@ $^

.PHONY: streamgen-tools streams-check
streamgen-tools: $(SG_BUILD)/ids_streamgen $(SG_BUILD)/model/ids_model

streams-check: streamgen-tools
	BUILD_DIR=$(abspath $(SG_BUILD)) bash $(SG_DIR)/check_streams.sh

TEST_TARGETS += streams-check
