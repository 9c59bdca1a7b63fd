# Ouessant-RC build entry points
SHELL := /bin/bash
BUILD ?= build
SEED ?= 1

include tools/tools.mk

.PHONY: all lint test elab clean

all: lint test elab

clean:
	rm -rf $(BUILD)
