# Hook after detailed placement: the ports' virtual clock follows the clock
# tree from here on. The setting is kept in the database for the later steps.
align_virtual_clocks -follow
