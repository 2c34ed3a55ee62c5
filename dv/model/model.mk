# Reference model library, renderer, tools and model unit tests

MODEL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= build
MODEL_BUILD ?= $(BUILD)/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra
MODEL_INCLUDE := $(MODEL_DIR)
MODEL_HEADERS := $(wildcard $(MODEL_DIR)/*.h)
MODEL_LIB := $(MODEL_BUILD)/libtmk_model.a
MODEL_LIB_OBJECTS := $(addprefix $(MODEL_BUILD)/,tmk_model.o tmk_model_double.o tmk_accuracy.o tmk_scene.o)

# Unit tests of the model, run by make test
MODEL_TESTS += model-test
# The accuracy target measured on the model itself
MODEL_TARGET_TESTS += model-accuracy

.PHONY: model-lib model-tools model-test model-accuracy model-accuracy-parts model-tuning model-accuracy-sgm \
	model-tuning-sgm model-accuracy-offset

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(MODEL_LIB): $(MODEL_LIB_OBJECTS)
	rm -f $@
	ar rcs $@ $^

$(MODEL_BUILD)/tmk_model_test: $(MODEL_BUILD)/tmk_model_test.o $(MODEL_LIB)
	$(MODEL_CXX) -o $@ $^

$(MODEL_BUILD)/tmk_render: $(MODEL_BUILD)/tmk_render_main.o $(MODEL_LIB)
	$(MODEL_CXX) -o $@ $^

$(MODEL_BUILD)/tmk_accuracy: $(MODEL_BUILD)/tmk_accuracy_main.o $(MODEL_LIB)
	$(MODEL_CXX) -o $@ $^

model-lib: $(MODEL_LIB)

model-tools: $(MODEL_BUILD)/tmk_render $(MODEL_BUILD)/tmk_accuracy

model-test: $(MODEL_BUILD)/tmk_model_test
	$(MODEL_BUILD)/tmk_model_test

model-accuracy: $(MODEL_BUILD)/tmk_accuracy
	$(MODEL_BUILD)/tmk_accuracy

# Where the fixed-point and double models part on the accuracy scene set
model-accuracy-parts: $(MODEL_BUILD)/tmk_accuracy
	$(MODEL_BUILD)/tmk_accuracy --parts

# UNIQUENESS RATIO and FLOOR swept on the tuning scene set, which shares no scene with the accuracy set
model-tuning: $(MODEL_BUILD)/tmk_accuracy
	$(MODEL_BUILD)/tmk_accuracy --tuning

# The accuracy scenes with every disparity 128 levels larger, run at search offset 128
model-accuracy-offset: $(MODEL_BUILD)/tmk_accuracy
	$(MODEL_BUILD)/tmk_accuracy --offset 128

# The accuracy target of SGM mode, fixed-point model only
model-accuracy-sgm: $(MODEL_BUILD)/tmk_accuracy
	$(MODEL_BUILD)/tmk_accuracy --sgm

# SGM_CTRL P1 and P2 swept on the tuning scene set in SGM mode
model-tuning-sgm: $(MODEL_BUILD)/tmk_accuracy
	$(MODEL_BUILD)/tmk_accuracy --tuning-sgm
