BUILD_DIR ?= $(abspath ../../build/py)
PYTHON ?= python3

VENV := $(BUILD_DIR)/venv
VENV_PYTHON := $(VENV)/bin/python

.PHONY: run clean

# The tests need only numpy and pytest. When the system Python lacks
# either, a venv under the build folder gets them from the package index.
$(BUILD_DIR)/python: | $(BUILD_DIR)
	@if $(PYTHON) -c 'import numpy, pytest' 2>/dev/null; then \
	  command -v $(PYTHON) > $@; \
	else \
	  $(PYTHON) -m venv --system-site-packages $(VENV) && \
	  $(VENV_PYTHON) -m pip install --quiet --disable-pip-version-check pytest && \
	  { $(VENV_PYTHON) -c 'import numpy' 2>/dev/null || \
	    $(VENV_PYTHON) -m pip install --quiet --disable-pip-version-check numpy; } && \
	  echo $(VENV_PYTHON) > $@; \
	fi

$(BUILD_DIR):
	mkdir -p $@

run: $(BUILD_DIR)/python
	PYTHONDONTWRITEBYTECODE=1 $$(cat $(BUILD_DIR)/python) -m pytest -q -p no:cacheprovider \
	  --junitxml=$(BUILD_DIR)/ref_layer.xml test_ref_layer.py
	@$(PYTHON) -c 'import sys, xml.etree.ElementTree as et; s = et.parse(sys.argv[1]).getroot().find("testsuite"); \
	  t, f, e, k = (int(s.get(a)) for a in ("tests", "failures", "errors", "skipped")); \
	  print(f"{t - f - e - k} passed, {f + e} failed")' $(BUILD_DIR)/ref_layer.xml

clean:
	rm -rf $(BUILD_DIR)
