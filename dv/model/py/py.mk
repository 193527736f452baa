# PYTHON MODELS AND CHECKS
PY_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
PYTHON ?= python3
PY_CASES ?= $(PY_DIR)/../../tests/cases
PY_MODEL_LIB ?= $(if $(MODEL_LIB),$(MODEL_LIB),build/model/libskr_model.so)
ACCURACY_SCENES ?=

.PHONY: scenes scenes-check check-scales accuracy accuracy-model accuracy-misses

# Rewrites the committed scenes and settings.
scenes:
	$(PYTHON) $(PY_DIR)/settings.py --out $(PY_CASES)
	$(PYTHON) $(PY_DIR)/scenes.py --out $(PY_CASES)

# Fails when the committed cases differ from what the generators give.
scenes-check:
	$(PYTHON) $(PY_DIR)/settings.py --out $(PY_CASES) --check
	$(PYTHON) $(PY_DIR)/scenes.py --out $(PY_CASES) --check

check-scales: $(PY_MODEL_LIB)
	$(PYTHON) $(PY_DIR)/check_scales.py --model-lib $(PY_MODEL_LIB)

# The model's run has a target of its own, so that make -k still scores the
# model when the RTL's frames fail.
accuracy: accuracy-model

accuracy-model: $(PY_MODEL_LIB)
	$(PYTHON) $(PY_DIR)/accuracy.py --model-lib $(PY_MODEL_LIB) $(ACCURACY_SCENES)

# Lists each keypoint of the double model that the bit-exact model misses,
# with the step where the two part.
accuracy-misses: $(PY_MODEL_LIB)
	$(PYTHON) $(PY_DIR)/misses.py --model-lib $(PY_MODEL_LIB) $(ACCURACY_SCENES)
