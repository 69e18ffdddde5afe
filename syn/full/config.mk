# Full-size build, synthesized and timed
SLV_BUILD = full
include $(dir $(lastword $(MAKEFILE_LIST)))../asap7.mk

# Map each module on its own; ABC on the flattened full design did not finish in an hour
export SYNTH_HIERARCHICAL = 1
