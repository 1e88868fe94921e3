# Parallel job runner
#
# Runs every JOB_DIR/*.job script once, in name order. Called from a recipe
# of the top Makefile it takes its slots from the caller's job server, so the
# whole run never uses more than the -j of the top make.

JOB_DIR ?= .
JOB_FILES := $(sort $(wildcard $(JOB_DIR)/*.job))

.PHONY: all $(JOB_FILES)

all: $(JOB_FILES)

$(JOB_FILES):
	@bash $@
