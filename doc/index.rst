Itasca-ESW
==========

Eight-port, 200 Gb/s shared-buffer Ethernet switch pipeline.

.. toctree::
   :maxdepth: 2

   architecture
   interfaces
   units/common_cells
   units/ingress_aggregator
   units/header_parser
   units/exact_match
   units/prefix_match
   units/action_resolver
   units/load_balancing
   units/acl
   units/buffer_manager
   units/admission
   units/queue_manager
   units/multicast_replicator
   units/egress_scheduler
   units/egress_dispatcher
   units/packet_editor
   units/control_unit
   units/statistics
   units/observability
   registers
   integration
   testplan
   known_issues
