# Sphinx settings for the Itasca-ESW documents (make doc; make lint builds them with every
# warning an error). The chapters are plain reStructuredText with Sphinx's toctree and :doc:
# cross-references; register_map.inc and register_enums.inc are included, not built alone.
project = "Itasca-ESW"
root_doc = "index"
html_theme = "alabaster"
html_show_sourcelink = False
