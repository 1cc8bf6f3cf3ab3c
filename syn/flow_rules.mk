# The flow copies these two files on to later steps but has no rule that says
# which step writes them, so a run from an empty folder stops without these.
$(RESULTS_DIR)/2_1_floorplan.sdc: $(RESULTS_DIR)/2_1_floorplan.odb
$(RESULTS_DIR)/5_1_grt.sdc: $(RESULTS_DIR)/5_1_grt.odb
