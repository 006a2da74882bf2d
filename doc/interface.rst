Gongga-ATS interface specification
==================================

.. include:: interface/ports.rst
.. include:: interface/time.rst
.. include:: interface/registers.rst
.. include:: interface/ingress.rst
.. include:: interface/merge.rst
.. include:: interface/lookup.rst
.. include:: interface/policing.rst
.. include:: interface/frer.rst
.. include:: interface/shaping.rst
.. include:: interface/buffer.rst
.. include:: interface/queues.rst
.. include:: interface/transmit.rst
.. include:: interface/preemption.rst
.. include:: interface/cut_through.rst
.. include:: interface/reset.rst
.. include:: interface/bounds.rst
