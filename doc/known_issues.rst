============
Known Issues
============

1 Open Issues
=============

Each open issue, missed target, failing test and feature not yet built is
listed below with its reason.

.. list-table:: Open issues
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Unit RTL
     - The units are placeholders with their final ports. They are being
       written.
